// Register file and status counters of the configuration unit. The command in
// execution reads or writes one register, and its reply data is the read view
// or, for a write, the value the register takes. The status blocks take the
// command-stage address a cycle early and deliver their counters in the answer
// stage, a cycle after the register reads.
module nbk_config_regs #(
    parameter integer NUM_CHANNELS = 64
) (
    input wire clk,
    input wire rst,

    // Command stage. The block is decided at execution, so only the offset
    // bits of this address are read here.
    input wire       status_clear,
    // verilator lint_off UNUSEDSIGNAL
    input wire [7:0] status_addr,
    // verilator lint_on UNUSEDSIGNAL

    // Command in execution
    input  wire        execute_write,
    input  wire [ 7:0] execute_addr,
    input  wire [31:0] execute_wdata,
    input  wire        write_fire,
    input  wire        clear_now,
    input  wire        refuse_event,
    output reg  [31:0] reply_data,
    output wire        reply_error,

    // Answer stage status data
    output wire        status_select,
    output reg  [31:0] status_data,

    // Router and timing state
    input wire        upstream_valid,
    input wire [ 1:0] upstream_port,
    input wire        upstream_change,
    input wire [ 1:0] upstream_old,
    input wire [ 1:0] upstream_new,
    input wire        hold_active,
    input wire [ 3:0] port_locked,
    input wire [ 1:0] epoch,
    input wire [31:0] now,
    input wire        failover_event,
    input wire        fine_active,

    // Register outputs
    output wire [  6:0] cfg_chip_id,
    output wire [  1:0] cfg_readout,
    output wire         cfg_src_self,
    output wire         cfg_src_cross,
    output wire         cfg_src_periodic,
    output wire         cfg_src_inject,
    output wire [  3:0] cfg_failover_mask,
    output wire         cfg_hold,
    output wire [  3:0] cfg_command_mask,
    output wire [  3:0] cfg_cmd_enable,
    output wire [  7:0] cfg_port_mode,
    output wire [ 31:0] cfg_weight,
    output wire [  4:0] cfg_hop_limit,
    output wire [  7:0] cfg_lock_errors,
    output wire [ 15:0] cfg_lock_window,
    output wire [  7:0] cfg_lock_commas,
    output wire [ 15:0] cfg_horizon,
    output wire [ 13:0] cfg_latency,
    output wire [ 12:0] cfg_pre,
    output wire [ 15:0] cfg_post,
    output wire [  7:0] cfg_holdoff,
    output wire [  1:0] cfg_samples,
    output wire [  7:0] cfg_conv_timeout,
    output wire [ 31:0] cfg_period,
    output wire [ 31:0] cfg_inj_time,
    output wire [ 31:0] cfg_sync_base,
    output wire [  7:0] cfg_inj_code,
    output wire [  1:0] cfg_inj_fine,
    output wire         cfg_fine,
    output wire         cfg_delta,
    output wire [ 63:0] cfg_inj_mask,
    output wire [ 63:0] cfg_ch_enable,
    output wire [ 10:0] cfg_run_room,
    output wire [ 63:0] fe_channel_enable,
    output wire [255:0] fe_threshold_trim,
    output wire [  7:0] fe_test_pulse_level,

    // Channel events
    input wire [ 63:0] ch_hit_event,
    input wire [ 63:0] ch_drop_event,
    input wire [ 63:0] ch_timeout_event,
    input wire [ 63:0] ch_late_done_event,
    input wire [ 63:0] fine_event,
    input wire [127:0] fine_event_q,

    // Chip events
    input wire        buf_drop_event,
    input wire        trig_accepted_event,
    input wire        trig_late_event,
    input wire        trig_busy_event,
    input wire        trig_missed_event,
    input wire        sync_count_event,
    input wire        stale_event,
    input wire [31:0] last_delta,

    // Port events and levels
    input wire [ 3:0] code_error_event,
    input wire [ 3:0] disp_error_event,
    input wire [ 3:0] crc_error_event,
    input wire [ 3:0] field_error_event,
    input wire [ 3:0] prbs_error_event,
    input wire [ 3:0] pkt_in_event,
    input wire [ 3:0] pkt_sent_event,
    input wire [ 3:0] xoff_wait,
    input wire [71:0] port_delay,
    input wire [ 3:0] port_stale,
    input wire [31:0] port_drift,
    input wire [ 3:0] fifo_overflow_event,
    input wire [ 3:0] hop_kill_event,
    input wire [ 3:0] lock_lost_event,
    input wire [ 3:0] abort_event,
    input wire [15:0] fifo_level,
    input wire [11:0] cmdq_level,
    input wire [ 3:0] kchar_sent_event
);

  `include "nbk_defs.vh"

  // Register fields
  localparam integer MODE_READOUT_LO = 0;
  localparam integer MODE_READOUT_W = 2;
  localparam integer MODE_SELF = 2;
  localparam integer MODE_CROSS = 3;
  localparam integer MODE_PERIODIC = 4;
  localparam integer MODE_INJECT = 5;
  localparam integer MODE_FINE = NBK_MODE_FINE;
  localparam integer MODE_FINE_ACTIVE = NBK_MODE_FINE_ACTIVE;
  localparam integer MODE_W = MODE_FINE + 1;
  localparam integer MODE_DELTA = NBK_MODE_DELTA;
  localparam integer INJ_CODE_W = NBK_INJ_CODE_FINE_HI + 1;
  localparam integer FINE_CHANNEL_W = NBK_FINE_SELECT_CHANNEL_HI + 1;
  localparam integer ROUTE_MASK_LO = 0;
  localparam integer ROUTE_HOLD = 8;
  localparam integer ROUTE_UPSTREAM_LO = 12;
  localparam integer ROUTE_UPSTREAM_VALID = 14;
  localparam integer LOCK_ERRORS_LO = 0;
  localparam integer LOCK_ERRORS_W = 8;
  localparam integer LOCK_WINDOW_LO = 8;
  localparam integer LOCK_WINDOW_W = 16;
  localparam integer LOCK_COMMAS_LO = 24;
  localparam integer LOCK_COMMAS_W = 8;
  localparam integer STATUS_LOCKED_LO = 0;
  localparam integer STATUS_EPOCH_LO = 4;
  localparam integer STATUS_HOLD = 6;
  localparam integer STATUS_FAILOVER = 7;
  localparam integer PORT_MODES_W = NBK_NUM_PORTS * NBK_PORT_MODE_W;
  localparam integer TEST_TIME_W = 24;
  localparam integer HOLDOFF_W = 8;
  localparam integer SAMPLES_W = NBK_SAMPLE_W;
  localparam integer CONV_TIMEOUT_W = 8;
  localparam integer TEST_PULSE_W = 8;
  localparam integer RUN_ROOM_W = NBK_BUFFER_ADDR_W;
  localparam integer WEIGHTS_W = NBK_NUM_PORTS * 8;
  localparam integer TRIMS_W = NBK_NUM_CHANNELS * NBK_TRIM_W;
  localparam integer TRIM_REGS = TRIMS_W / NBK_REG_W;
  localparam integer TRIM_INDEX_W = $clog2(TRIM_REGS);
  localparam integer DELAY_FIELD_W = NBK_RES_W + 2;
  localparam integer FIFO_LEVEL_W = 4;
  localparam integer CMDQ_LEVEL_W = 3;

  // Address blocks
  localparam integer CHANNEL_READ_W = 2;
  localparam integer CHIP_READ_W = 3;
  localparam integer FINE_READ_W = 2;
  localparam integer PORT_INDEX_W = 4;
  localparam [31:0] PORT_BLOCK_SIZE = NBK_NUM_PORTS * NBK_PORT_REG_STRIDE;
  localparam [31:0] TRIM_BLOCK_SIZE = TRIM_REGS;

  // Where the read value of the reply comes from
  localparam [2:0] SOURCE_LOCAL = 3'd0;
  localparam [2:0] SOURCE_CHANNEL = 3'd1;
  localparam [2:0] SOURCE_CHIP = 3'd2;
  localparam [2:0] SOURCE_PORT = 3'd3;
  localparam [2:0] SOURCE_FINE = 3'd4;

  // Channel bits of a reduced build. The bits of channels that are not built
  // stay 0, so synthesis removes their flops.
  localparam [NBK_NUM_CHANNELS-1:0] BUILT_CHANNELS =
      {NBK_NUM_CHANNELS{1'b1}} >> (NBK_NUM_CHANNELS - NUM_CHANNELS);
  localparam [TRIMS_W-1:0] BUILT_TRIMS =
      {TRIMS_W{1'b1}} >> (NBK_TRIM_W * (NBK_NUM_CHANNELS - NUM_CHANNELS));

  // Mask of a full-width register
  localparam [NBK_REG_W-1:0] ALL_ONES = {NBK_REG_W{1'b1}};

  // Which way a write goes
  localparam [2:0] WRITE_IGNORED = 3'd0;
  localparam [2:0] WRITE_PLAIN = 3'd1;
  localparam [2:0] WRITE_ROUTE = 3'd2;
  localparam [2:0] WRITE_CMD_ENABLE = 3'd3;
  localparam [2:0] WRITE_PORT_MODE = 3'd4;
  localparam [2:0] WRITE_ACTION = 3'd5;

  genvar port;
  genvar trim;

  // Registers
  reg [NBK_CHIP_ID_W-1:0] chip_id_reg;
  reg [MODE_W-1:0] mode_reg;
  reg delta_reg;
  reg [NBK_NUM_PORTS-1:0] failover_mask_reg;
  reg hold_reg;
  reg [NBK_NUM_PORTS-1:0] command_mask_reg;
  reg [NBK_NUM_PORTS-1:0] cmd_enable_reg;
  reg [NBK_NUM_PORTS-1:0] cmd_enable_next;
  reg [PORT_MODES_W-1:0] port_mode_reg;
  reg [TEST_TIME_W-1:0] port_test_time_reg;
  reg [TEST_TIME_W-1:0] test_time_left_reg;
  reg [WEIGHTS_W-1:0] weight_reg;
  reg [NBK_HOP_W-1:0] hop_limit_reg;
  reg [NBK_REG_W-1:0] lock_cfg_reg;
  reg [NBK_H_W-1:0] horizon_reg;
  reg [NBK_L_W-1:0] latency_reg;
  reg [NBK_PRE_W-1:0] pre_reg;
  reg [NBK_POST_W-1:0] post_reg;
  reg [HOLDOFF_W-1:0] holdoff_reg;
  reg [SAMPLES_W-1:0] samples_reg;
  reg [CONV_TIMEOUT_W-1:0] conv_timeout_reg;
  reg [NBK_TIME_W-1:0] period_reg;
  reg [NBK_TIME_W-1:0] inj_time_reg;
  reg [NBK_TIME_W-1:0] sync_base_reg;
  reg [INJ_CODE_W-1:0] inj_code_reg;
  reg [NBK_NUM_CHANNELS-1:0] inj_mask_reg;
  reg [NBK_NUM_CHANNELS-1:0] ch_enable_reg;
  reg [TEST_PULSE_W-1:0] test_pulse_reg;
  reg [RUN_ROOM_W-1:0] run_room_reg;
  reg [NBK_REG_W-1:0] scratch_reg;
  reg [NBK_REG_W-1:0] trim_reg[0:TRIM_REGS-1];
  wire [NBK_REG_W-1:0] trim_mask[0:TRIM_REGS-1];
  reg [NBK_CHANNEL_W-1:0] ch_select_reg;
  reg [FINE_CHANNEL_W-1:0] fine_channel_reg;
  reg fine_all_reg;
  reg failover_seen_reg;
  reg upstream_valid_reg;

  wire upstream_move = upstream_change && upstream_valid_reg;

  // Address blocks
  wire [NBK_ADDR_W-1:0] port_offset = execute_addr - NBK_REG_PORT_BASE;
  wire in_port_block = (execute_addr >= NBK_REG_PORT_BASE) &&
      (port_offset < PORT_BLOCK_SIZE[NBK_ADDR_W-1:0]);
  wire [NBK_PORT_W-1:0] port_number = port_offset[PORT_INDEX_W+:NBK_PORT_W];
  wire [NBK_ADDR_W-1:0] trim_offset = execute_addr - NBK_REG_TRIM_BASE;
  wire in_trim_block = (execute_addr >= NBK_REG_TRIM_BASE) &&
      (trim_offset < TRIM_BLOCK_SIZE[NBK_ADDR_W-1:0]);
  wire [TRIM_INDEX_W-1:0] trim_index = trim_offset[TRIM_INDEX_W-1:0];

  // Read selects of the status blocks, from the command stage
  wire [PORT_INDEX_W-1:0] port_read_index =
      status_addr[PORT_INDEX_W-1:0] - NBK_REG_PORT_BASE[PORT_INDEX_W-1:0];
  wire [CHANNEL_READ_W-1:0] channel_read_index =
      status_addr[CHANNEL_READ_W-1:0] - NBK_REG_CH_HITS[CHANNEL_READ_W-1:0];
  wire [CHIP_READ_W-1:0] chip_read_index =
      status_addr[CHIP_READ_W-1:0] - NBK_REG_BUF_DROPS[CHIP_READ_W-1:0];
  wire [FINE_READ_W-1:0] fine_read_index =
      status_addr[FINE_READ_W-1:0] - NBK_REG_FINE_COUNT_BASE[FINE_READ_W-1:0];

  // Status read data
  wire [NBK_REG_W-1:0] hold_refused_count;
  wire [NBK_REG_W-1:0] channel_read_data;
  wire [NBK_REG_W-1:0] chip_read_data;
  wire [NBK_REG_W-1:0] fine_read_data;
  wire [NBK_REG_W-1:0] port_read_data[0:NBK_NUM_PORTS-1];
  reg [2:0] answer_source_reg;
  reg [NBK_PORT_W-1:0] answer_port_number_reg;

  // Execution
  reg [NBK_REG_W-1:0] read_value;
  reg [NBK_REG_W-1:0] write_mask;
  reg [NBK_REG_W-1:0] read_only_mask;
  reg [2:0] write_kind;
  reg address_known;
  reg [2:0] read_source;
  reg [NBK_REG_W-1:0] route_written;
  reg [NBK_REG_W-1:0] port_mode_written;

  // Chip counters
  nbk_config_chip_status u_chip_status (
      .clk                (clk),
      .rst                (rst),
      .clear              (status_clear),
      .buf_drop_event     (buf_drop_event),
      .trig_accepted_event(trig_accepted_event),
      .trig_late_event    (trig_late_event),
      .trig_busy_event    (trig_busy_event),
      .trig_missed_event  (trig_missed_event),
      .sync_count_event   (sync_count_event),
      .stale_event        (stale_event),
      .last_delta         (last_delta),
      .read_index         (chip_read_index),
      .read_data          (chip_read_data)
  );

  nbk_config_counter u_hold_refused (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear_now),
      .increment(refuse_event),
      .value    (hold_refused_count)
  );

  // Channel counters
  nbk_config_channel_status #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_channel_status (
      .clk               (clk),
      .rst               (rst),
      .clear             (status_clear),
      .ch_hit_event      (ch_hit_event),
      .ch_drop_event     (ch_drop_event),
      .ch_timeout_event  (ch_timeout_event),
      .ch_late_done_event(ch_late_done_event),
      .channel_select    (ch_select_reg),
      .read_index        (channel_read_index),
      .read_data         (channel_read_data)
  );

  // Code-density counters
  nbk_config_fine_status #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_fine_status (
      .clk           (clk),
      .rst           (rst),
      .clear         (status_clear),
      .fine_event    (fine_event),
      .fine_event_q  (fine_event_q),
      .select_channel(fine_channel_reg),
      .select_all    (fine_all_reg),
      .read_index    (fine_read_index),
      .read_data     (fine_read_data)
  );

  // Port counters
  generate
    for (port = 0; port < NBK_NUM_PORTS; port = port + 1) begin : g_port
      nbk_config_port_status u_port_status (
          .clk                (clk),
          .rst                (rst),
          .clear              (status_clear),
          .code_error_event   (code_error_event[port]),
          .disp_error_event   (disp_error_event[port]),
          .crc_error_event    (crc_error_event[port]),
          .field_error_event  (field_error_event[port]),
          .prbs_error_event   (prbs_error_event[port]),
          .pkt_in_event       (pkt_in_event[port]),
          .pkt_sent_event     (pkt_sent_event[port]),
          .xoff_wait          (xoff_wait[port]),
          .fifo_overflow_event(fifo_overflow_event[port]),
          .hop_kill_event     (hop_kill_event[port]),
          .lock_lost_event    (lock_lost_event[port]),
          .abort_event        (abort_event[port]),
          .kchar_sent_event   (kchar_sent_event[port]),
          .port_delay         (port_delay[DELAY_FIELD_W*port+:DELAY_FIELD_W]),
          .port_stale         (port_stale[port]),
          .port_drift         (port_drift[NBK_DRIFT_W*port+:NBK_DRIFT_W]),
          .fifo_level         (fifo_level[FIFO_LEVEL_W*port+:FIFO_LEVEL_W]),
          .cmdq_level         (cmdq_level[CMDQ_LEVEL_W*port+:CMDQ_LEVEL_W]),
          .read_index         (port_read_index),
          .read_data          (port_read_data[port])
      );
    end
  endgenerate

  // Read view and write kind of the addressed register
  always @* begin
    read_value     = {NBK_REG_W{1'b0}};
    write_mask     = {NBK_REG_W{1'b0}};
    read_only_mask = {NBK_REG_W{1'b0}};
    write_kind     = WRITE_IGNORED;
    address_known  = 1'b1;
    read_source    = SOURCE_LOCAL;

    case (execute_addr)
      NBK_REG_ID_CODE: read_value = NBK_ID_CODE_VALUE;
      NBK_REG_CHIP_ID: begin
        read_value[NBK_CHIP_ID_W-1:0] = chip_id_reg;
        write_mask[NBK_CHIP_ID_W-1:0] = {NBK_CHIP_ID_W{1'b1}};
        write_kind                    = WRITE_PLAIN;
      end
      NBK_REG_MODE: begin
        read_value[MODE_W-1:0]           = mode_reg;
        read_value[MODE_FINE_ACTIVE]     = fine_active;
        read_value[MODE_DELTA]           = delta_reg;
        write_mask[MODE_W-1:0]           = {MODE_W{1'b1}};
        write_mask[MODE_DELTA]           = 1'b1;
        read_only_mask[MODE_FINE_ACTIVE] = 1'b1;
        write_kind                       = WRITE_PLAIN;
      end
      NBK_REG_ACTION: write_kind = WRITE_ACTION;
      NBK_REG_ROUTE: begin
        read_value[ROUTE_MASK_LO+:NBK_NUM_PORTS]  = failover_mask_reg;
        read_value[ROUTE_HOLD]                    = hold_reg;
        read_value[ROUTE_UPSTREAM_LO+:NBK_PORT_W] = upstream_port;
        read_value[ROUTE_UPSTREAM_VALID]          = upstream_valid;
        write_kind                                = WRITE_ROUTE;
      end
      NBK_REG_COMMAND_MASK: begin
        read_value[NBK_NUM_PORTS-1:0] = command_mask_reg;
        write_mask[NBK_NUM_PORTS-1:0] = {NBK_NUM_PORTS{1'b1}};
        write_kind                    = WRITE_PLAIN;
      end
      NBK_REG_CMD_ENABLE: begin
        read_value[NBK_NUM_PORTS-1:0] = cmd_enable_reg;
        write_kind                    = WRITE_CMD_ENABLE;
      end
      NBK_REG_PORT_MODE: begin
        read_value[PORT_MODES_W-1:0] = port_mode_reg;
        write_kind                   = WRITE_PORT_MODE;
      end
      NBK_REG_PORT_TEST_TIME: begin
        read_value[TEST_TIME_W-1:0] = port_test_time_reg;
        write_mask[TEST_TIME_W-1:0] = {TEST_TIME_W{1'b1}};
        write_kind                  = WRITE_PLAIN;
      end
      NBK_REG_LINK_RESET: write_kind = WRITE_ACTION;
      NBK_REG_WEIGHT: begin
        read_value = weight_reg;
        write_mask = ALL_ONES;
        write_kind = WRITE_PLAIN;
      end
      NBK_REG_HOP_LIMIT: begin
        read_value[NBK_HOP_W-1:0] = hop_limit_reg;
        write_mask[NBK_HOP_W-1:0] = {NBK_HOP_W{1'b1}};
        write_kind                = WRITE_PLAIN;
      end
      NBK_REG_LOCK_CFG: begin
        read_value = lock_cfg_reg;
        write_mask = ALL_ONES;
        write_kind = WRITE_PLAIN;
      end
      NBK_REG_HORIZON: begin
        read_value[NBK_H_W-1:0] = horizon_reg;
        write_mask[NBK_H_W-1:0] = {NBK_H_W{1'b1}};
        write_kind              = WRITE_PLAIN;
      end
      NBK_REG_LATENCY: begin
        read_value[NBK_L_W-1:0] = latency_reg;
        write_mask[NBK_L_W-1:0] = {NBK_L_W{1'b1}};
        write_kind              = WRITE_PLAIN;
      end
      NBK_REG_PRE: begin
        read_value[NBK_PRE_W-1:0] = pre_reg;
        write_mask[NBK_PRE_W-1:0] = {NBK_PRE_W{1'b1}};
        write_kind                = WRITE_PLAIN;
      end
      NBK_REG_POST: begin
        read_value[NBK_POST_W-1:0] = post_reg;
        write_mask[NBK_POST_W-1:0] = {NBK_POST_W{1'b1}};
        write_kind                 = WRITE_PLAIN;
      end
      NBK_REG_HOLDOFF: begin
        read_value[HOLDOFF_W-1:0] = holdoff_reg;
        write_mask[HOLDOFF_W-1:0] = {HOLDOFF_W{1'b1}};
        write_kind                = WRITE_PLAIN;
      end
      NBK_REG_SAMPLES: begin
        read_value[SAMPLES_W-1:0] = samples_reg;
        write_mask[SAMPLES_W-1:0] = {SAMPLES_W{1'b1}};
        write_kind                = WRITE_PLAIN;
      end
      NBK_REG_CONV_TIMEOUT: begin
        read_value[CONV_TIMEOUT_W-1:0] = conv_timeout_reg;
        write_mask[CONV_TIMEOUT_W-1:0] = {CONV_TIMEOUT_W{1'b1}};
        write_kind                     = WRITE_PLAIN;
      end
      NBK_REG_PERIOD: begin
        read_value = period_reg;
        write_mask = ALL_ONES;
        write_kind = WRITE_PLAIN;
      end
      NBK_REG_INJ_TIME: begin
        read_value = inj_time_reg;
        write_mask = ALL_ONES;
        write_kind = WRITE_PLAIN;
      end
      NBK_REG_SYNC_BASE: begin
        read_value = sync_base_reg;
        write_mask = ALL_ONES;
        write_kind = WRITE_PLAIN;
      end
      NBK_REG_INJ_CODE: begin
        read_value[INJ_CODE_W-1:0] = inj_code_reg;
        write_mask[INJ_CODE_W-1:0] = {INJ_CODE_W{1'b1}};
        write_kind                 = WRITE_PLAIN;
      end
      NBK_REG_INJ_MASK_LO: begin
        read_value = inj_mask_reg[0+:NBK_REG_W];
        write_mask = BUILT_CHANNELS[0+:NBK_REG_W];
        write_kind = WRITE_PLAIN;
      end
      NBK_REG_INJ_MASK_HI: begin
        read_value = inj_mask_reg[NBK_REG_W+:NBK_REG_W];
        write_mask = BUILT_CHANNELS[NBK_REG_W+:NBK_REG_W];
        write_kind = WRITE_PLAIN;
      end
      NBK_REG_CH_ENABLE_LO: begin
        read_value = ch_enable_reg[0+:NBK_REG_W];
        write_mask = BUILT_CHANNELS[0+:NBK_REG_W];
        write_kind = WRITE_PLAIN;
      end
      NBK_REG_CH_ENABLE_HI: begin
        read_value = ch_enable_reg[NBK_REG_W+:NBK_REG_W];
        write_mask = BUILT_CHANNELS[NBK_REG_W+:NBK_REG_W];
        write_kind = WRITE_PLAIN;
      end
      NBK_REG_TEST_PULSE: begin
        read_value[TEST_PULSE_W-1:0] = test_pulse_reg;
        write_mask[TEST_PULSE_W-1:0] = {TEST_PULSE_W{1'b1}};
        write_kind                   = WRITE_PLAIN;
      end
      NBK_REG_RUN_ROOM: begin
        read_value[RUN_ROOM_W-1:0] = run_room_reg;
        write_mask[RUN_ROOM_W-1:0] = {RUN_ROOM_W{1'b1}};
        write_kind                 = WRITE_PLAIN;
      end
      NBK_REG_STATUS: begin
        read_value[STATUS_LOCKED_LO+:NBK_NUM_PORTS] = port_locked;
        read_value[STATUS_EPOCH_LO+:NBK_EPOCH_W]    = epoch;
        read_value[STATUS_HOLD]                     = hold_active;
        read_value[STATUS_FAILOVER]                 = failover_seen_reg;
      end
      NBK_REG_TIME: read_value = now;
      NBK_REG_HOLD_REFUSED: read_value = hold_refused_count;
      NBK_REG_SCRATCH: begin
        read_value = scratch_reg;
        write_mask = ALL_ONES;
        write_kind = WRITE_PLAIN;
      end
      NBK_REG_CH_SELECT: begin
        read_value[NBK_CHANNEL_W-1:0] = ch_select_reg;
        write_mask[NBK_CHANNEL_W-1:0] = {NBK_CHANNEL_W{1'b1}};
        write_kind                    = WRITE_PLAIN;
      end
      NBK_REG_FINE_SELECT: begin
        read_value[FINE_CHANNEL_W-1:0]  = fine_channel_reg;
        read_value[NBK_FINE_SELECT_ALL] = fine_all_reg;
        write_mask[FINE_CHANNEL_W-1:0]  = {FINE_CHANNEL_W{1'b1}};
        write_mask[NBK_FINE_SELECT_ALL] = 1'b1;
        write_kind                      = WRITE_PLAIN;
      end
      NBK_REG_CH_HITS, NBK_REG_CH_DROPS, NBK_REG_CH_TIMEOUTS, NBK_REG_CH_LATE_DONE:
      read_source = SOURCE_CHANNEL;
      NBK_REG_BUF_DROPS, NBK_REG_TRIG_ACCEPTED, NBK_REG_TRIG_LATE, NBK_REG_TRIG_BUSY,
          NBK_REG_TRIG_MISSED, NBK_REG_SYNC_COUNT, NBK_REG_STALE, NBK_REG_LAST_DELTA:
      read_source = SOURCE_CHIP;
      NBK_REG_FINE_COUNT_BASE, NBK_REG_FINE_COUNT_BASE + 8'd1, NBK_REG_FINE_COUNT_BASE + 8'd2,
          NBK_REG_FINE_COUNT_BASE + 8'd3:
      read_source = SOURCE_FINE;
      default: begin
        if (in_trim_block) begin
          read_value = trim_reg[trim_index];
          write_mask = trim_mask[trim_index];
          write_kind = WRITE_PLAIN;
        end else if (in_port_block) begin
          read_source = SOURCE_PORT;
        end else begin
          address_known = 1'b0;
        end
      end
    endcase
  end

  // Command enables follow the upstream port. A write in the same cycle
  // is applied first, so a failover is never lost behind it.
  always @* begin
    cmd_enable_next = cmd_enable_reg;
    if (write_fire && (execute_addr == NBK_REG_CMD_ENABLE)) begin
      cmd_enable_next = execute_wdata[NBK_NUM_PORTS-1:0];
    end
    if (upstream_move && cmd_enable_next[upstream_old]) begin
      cmd_enable_next[upstream_old] = 1'b0;
      cmd_enable_next[upstream_new] = 1'b1;
    end
  end

  // New values of the special registers
  always @* begin
    route_written                               = read_value;
    route_written[ROUTE_MASK_LO+:NBK_NUM_PORTS] = execute_wdata[ROUTE_MASK_LO+:NBK_NUM_PORTS];
    route_written[ROUTE_HOLD]                   = execute_wdata[ROUTE_HOLD];

    port_mode_written                           = {NBK_REG_W{1'b0}};
    if (port_test_time_reg != {TEST_TIME_W{1'b0}}) begin
      port_mode_written[PORT_MODES_W-1:0] = execute_wdata[PORT_MODES_W-1:0];
    end
  end

  // Reply
  always @* begin
    reply_data = read_value;
    if (execute_write) begin
      case (write_kind)
        WRITE_PLAIN:      reply_data = (execute_wdata & write_mask) | (read_value & read_only_mask);
        WRITE_ROUTE:      reply_data = route_written;
        WRITE_CMD_ENABLE: reply_data = {{(NBK_REG_W - NBK_NUM_PORTS) {1'b0}}, cmd_enable_next};
        WRITE_PORT_MODE:  reply_data = port_mode_written;
        WRITE_ACTION:     reply_data = {NBK_REG_W{1'b0}};
        default:          reply_data = read_value;
      endcase
    end
  end

  assign reply_error = !address_known;

  // Status data joins the reply in the answer stage
  always @(posedge clk) begin
    answer_source_reg      <= read_source;
    answer_port_number_reg <= port_number;
  end

  assign status_select = answer_source_reg != SOURCE_LOCAL;

  always @* begin
    case (answer_source_reg)
      SOURCE_CHANNEL: status_data = channel_read_data;
      SOURCE_CHIP:    status_data = chip_read_data;
      SOURCE_PORT:    status_data = port_read_data[answer_port_number_reg];
      SOURCE_FINE:    status_data = fine_read_data;
      default:        status_data = {NBK_REG_W{1'b0}};
    endcase
  end

  // Register file
  always @(posedge clk) begin
    if (rst) begin
      chip_id_reg        <= NBK_CHIP_ID_DEFAULT;
      mode_reg           <= NBK_RST_MODE[MODE_W-1:0];
      delta_reg          <= NBK_RST_MODE[MODE_DELTA];
      failover_mask_reg  <= {NBK_NUM_PORTS{1'b0}};
      hold_reg           <= 1'b0;
      command_mask_reg   <= {NBK_NUM_PORTS{1'b0}};
      port_test_time_reg <= NBK_RST_PORT_TEST_TIME[TEST_TIME_W-1:0];
      weight_reg         <= NBK_RST_WEIGHT;
      hop_limit_reg      <= NBK_RST_HOP_LIMIT[NBK_HOP_W-1:0];
      lock_cfg_reg       <= NBK_RST_LOCK_CFG;
      horizon_reg        <= NBK_RST_HORIZON[NBK_H_W-1:0];
      latency_reg        <= NBK_RST_LATENCY[NBK_L_W-1:0];
      pre_reg            <= NBK_RST_PRE[NBK_PRE_W-1:0];
      post_reg           <= NBK_RST_POST[NBK_POST_W-1:0];
      holdoff_reg        <= NBK_RST_HOLDOFF[HOLDOFF_W-1:0];
      samples_reg        <= {SAMPLES_W{1'b0}};
      conv_timeout_reg   <= NBK_RST_CONV_TIMEOUT[CONV_TIMEOUT_W-1:0];
      period_reg         <= NBK_RST_PERIOD;
      inj_time_reg       <= {NBK_TIME_W{1'b0}};
      sync_base_reg      <= {NBK_TIME_W{1'b0}};
      inj_code_reg       <= {INJ_CODE_W{1'b0}};
      inj_mask_reg       <= {NBK_NUM_CHANNELS{1'b0}};
      ch_enable_reg      <= {NBK_RST_CH_ENABLE, NBK_RST_CH_ENABLE} & BUILT_CHANNELS;
      test_pulse_reg     <= {TEST_PULSE_W{1'b0}};
      run_room_reg       <= NBK_RST_RUN_ROOM[RUN_ROOM_W-1:0];
      scratch_reg        <= {NBK_REG_W{1'b0}};
      ch_select_reg      <= {NBK_CHANNEL_W{1'b0}};
      fine_channel_reg   <= {FINE_CHANNEL_W{1'b0}};
      fine_all_reg       <= 1'b0;
    end else if (write_fire) begin
      case (execute_addr)
        NBK_REG_CHIP_ID:        chip_id_reg <= execute_wdata[NBK_CHIP_ID_W-1:0];
        NBK_REG_MODE: begin
          mode_reg  <= execute_wdata[MODE_W-1:0];
          delta_reg <= execute_wdata[MODE_DELTA];
        end
        NBK_REG_ROUTE: begin
          failover_mask_reg <= execute_wdata[ROUTE_MASK_LO+:NBK_NUM_PORTS];
          hold_reg          <= execute_wdata[ROUTE_HOLD];
        end
        NBK_REG_COMMAND_MASK:   command_mask_reg <= execute_wdata[NBK_NUM_PORTS-1:0];
        NBK_REG_PORT_TEST_TIME: port_test_time_reg <= execute_wdata[TEST_TIME_W-1:0];
        NBK_REG_WEIGHT:         weight_reg <= execute_wdata;
        NBK_REG_HOP_LIMIT:      hop_limit_reg <= execute_wdata[NBK_HOP_W-1:0];
        NBK_REG_LOCK_CFG:       lock_cfg_reg <= execute_wdata;
        NBK_REG_HORIZON:        horizon_reg <= execute_wdata[NBK_H_W-1:0];
        NBK_REG_LATENCY:        latency_reg <= execute_wdata[NBK_L_W-1:0];
        NBK_REG_PRE:            pre_reg <= execute_wdata[NBK_PRE_W-1:0];
        NBK_REG_POST:           post_reg <= execute_wdata[NBK_POST_W-1:0];
        NBK_REG_HOLDOFF:        holdoff_reg <= execute_wdata[HOLDOFF_W-1:0];
        NBK_REG_SAMPLES:        samples_reg <= execute_wdata[SAMPLES_W-1:0];
        NBK_REG_CONV_TIMEOUT:   conv_timeout_reg <= execute_wdata[CONV_TIMEOUT_W-1:0];
        NBK_REG_PERIOD:         period_reg <= execute_wdata;
        NBK_REG_INJ_TIME:       inj_time_reg <= execute_wdata;
        NBK_REG_SYNC_BASE:      sync_base_reg <= execute_wdata;
        NBK_REG_INJ_CODE:       inj_code_reg <= execute_wdata[INJ_CODE_W-1:0];
        NBK_REG_INJ_MASK_LO:    inj_mask_reg[0+:NBK_REG_W] <= execute_wdata & write_mask;
        NBK_REG_INJ_MASK_HI:    inj_mask_reg[NBK_REG_W+:NBK_REG_W] <= execute_wdata & write_mask;
        NBK_REG_CH_ENABLE_LO:   ch_enable_reg[0+:NBK_REG_W] <= execute_wdata & write_mask;
        NBK_REG_CH_ENABLE_HI:   ch_enable_reg[NBK_REG_W+:NBK_REG_W] <= execute_wdata & write_mask;
        NBK_REG_TEST_PULSE:     test_pulse_reg <= execute_wdata[TEST_PULSE_W-1:0];
        NBK_REG_RUN_ROOM:       run_room_reg <= execute_wdata[RUN_ROOM_W-1:0];
        NBK_REG_SCRATCH:        scratch_reg <= execute_wdata;
        NBK_REG_CH_SELECT:      ch_select_reg <= execute_wdata[NBK_CHANNEL_W-1:0];
        NBK_REG_FINE_SELECT: begin
          fine_channel_reg <= execute_wdata[FINE_CHANNEL_W-1:0];
          fine_all_reg     <= execute_wdata[NBK_FINE_SELECT_ALL];
        end
        default:                ;
      endcase
    end
  end

  // Threshold trims
  generate
    for (trim = 0; trim < TRIM_REGS; trim = trim + 1) begin : g_trim
      assign trim_mask[trim] = BUILT_TRIMS[NBK_REG_W*trim+:NBK_REG_W];

      always @(posedge clk) begin
        if (rst) begin
          trim_reg[trim] <= {NBK_REG_W{1'b0}};
        end else if (write_fire && in_trim_block && (trim_index == trim)) begin
          trim_reg[trim] <= execute_wdata & trim_mask[trim];
        end
      end

      assign fe_threshold_trim[NBK_REG_W*trim+:NBK_REG_W] = trim_reg[trim];
    end
  endgenerate

  // Command enables and status flags
  always @(posedge clk) begin
    if (rst) begin
      cmd_enable_reg     <= NBK_RST_CMD_ENABLE[NBK_NUM_PORTS-1:0];
      upstream_valid_reg <= 1'b0;
      failover_seen_reg  <= 1'b0;
    end else begin
      cmd_enable_reg     <= cmd_enable_next;
      upstream_valid_reg <= upstream_valid;
      failover_seen_reg  <= (failover_seen_reg && !clear_now) || failover_event;
    end
  end

  // Port test modes, each write starts a new test time and a zero test
  // time leaves every port normal
  always @(posedge clk) begin
    if (rst) begin
      port_mode_reg      <= {PORT_MODES_W{1'b0}};
      test_time_left_reg <= {TEST_TIME_W{1'b0}};
    end else if (write_fire && (execute_addr == NBK_REG_PORT_MODE)) begin
      port_mode_reg      <= port_mode_written[PORT_MODES_W-1:0];
      test_time_left_reg <= port_test_time_reg;
    end else if (test_time_left_reg != {TEST_TIME_W{1'b0}}) begin
      test_time_left_reg <= test_time_left_reg - 1'b1;
      if (test_time_left_reg == {{(TEST_TIME_W - 1) {1'b0}}, 1'b1}) begin
        port_mode_reg <= {PORT_MODES_W{1'b0}};
      end
    end
  end

  // Outputs
  assign cfg_chip_id         = chip_id_reg;
  assign cfg_readout         = mode_reg[MODE_READOUT_LO+:MODE_READOUT_W];
  assign cfg_src_self        = mode_reg[MODE_SELF];
  assign cfg_src_cross       = mode_reg[MODE_CROSS];
  assign cfg_src_periodic    = mode_reg[MODE_PERIODIC];
  assign cfg_src_inject      = mode_reg[MODE_INJECT];
  assign cfg_failover_mask   = failover_mask_reg;
  assign cfg_hold            = hold_reg;
  assign cfg_command_mask    = command_mask_reg;
  assign cfg_cmd_enable      = cmd_enable_reg;
  assign cfg_port_mode       = port_mode_reg;
  assign cfg_weight          = weight_reg;
  assign cfg_hop_limit       = hop_limit_reg;
  assign cfg_lock_errors     = lock_cfg_reg[LOCK_ERRORS_LO+:LOCK_ERRORS_W];
  assign cfg_lock_window     = lock_cfg_reg[LOCK_WINDOW_LO+:LOCK_WINDOW_W];
  assign cfg_lock_commas     = lock_cfg_reg[LOCK_COMMAS_LO+:LOCK_COMMAS_W];
  assign cfg_horizon         = horizon_reg;
  assign cfg_latency         = latency_reg;
  assign cfg_pre             = pre_reg;
  assign cfg_post            = post_reg;
  assign cfg_holdoff         = holdoff_reg;
  assign cfg_samples         = samples_reg;
  assign cfg_conv_timeout    = conv_timeout_reg;
  assign cfg_period          = period_reg;
  assign cfg_inj_time        = inj_time_reg;
  assign cfg_sync_base       = sync_base_reg;
  assign cfg_inj_code        = inj_code_reg[NBK_CODE_W-1:0];
  assign cfg_inj_fine        = inj_code_reg[NBK_INJ_CODE_FINE_LO+:NBK_FINE_W];
  assign cfg_fine            = mode_reg[MODE_FINE];
  assign cfg_delta           = delta_reg;
  assign cfg_inj_mask        = inj_mask_reg;
  assign cfg_ch_enable       = ch_enable_reg;
  assign cfg_run_room        = run_room_reg;
  assign fe_channel_enable   = ch_enable_reg;
  assign fe_test_pulse_level = test_pulse_reg;

endmodule
