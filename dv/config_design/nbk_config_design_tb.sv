// Directed smoke test of nbk_config against the register table of the
// interface specification

// Testbench arithmetic mixes widths freely, and several processes drive
// the stimulus in turn
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off MULTIDRIVEN

module nbk_config_design_tb;

  // Access kinds of the register table
  localparam int ACCESS_NONE = 0;
  localparam int ACCESS_RO = 1;
  localparam int ACCESS_RW = 2;
  localparam int ACCESS_WO = 3;

  // Register addresses, as in the specification
  localparam byte unsigned ADDR_ID_CODE = 8'h00;
  localparam byte unsigned ADDR_CHIP_ID = 8'h01;
  localparam byte unsigned ADDR_MODE = 8'h02;
  localparam byte unsigned ADDR_ACTION = 8'h03;
  localparam byte unsigned ADDR_ROUTE = 8'h04;
  localparam byte unsigned ADDR_COMMAND_MASK = 8'h05;
  localparam byte unsigned ADDR_CMD_ENABLE = 8'h06;
  localparam byte unsigned ADDR_PORT_MODE = 8'h07;
  localparam byte unsigned ADDR_PORT_TEST_TIME = 8'h08;
  localparam byte unsigned ADDR_LINK_RESET = 8'h09;
  localparam byte unsigned ADDR_LOCK_CFG = 8'h0C;
  localparam byte unsigned ADDR_STATUS = 8'h1D;
  localparam byte unsigned ADDR_TIME = 8'h1E;
  localparam byte unsigned ADDR_TRIM = 8'h20;
  localparam byte unsigned ADDR_CH_SELECT = 8'h28;
  localparam byte unsigned ADDR_CH_HITS = 8'h29;
  localparam byte unsigned ADDR_BUF_DROPS = 8'h30;
  localparam byte unsigned ADDR_LAST_DELTA = 8'h37;
  localparam byte unsigned ADDR_HOLD_REFUSED = 8'h38;
  localparam byte unsigned ADDR_SYNC_BASE = 8'h39;
  localparam byte unsigned ADDR_INJ_CODE = 8'h16;
  localparam byte unsigned ADDR_FINE_SELECT = 8'h3A;
  localparam byte unsigned ADDR_FINE_COUNT = 8'h3C;
  localparam byte unsigned ADDR_SCRATCH = 8'h1F;
  localparam byte unsigned ADDR_PORT_BASE = 8'h40;

  // Design figures that the specification does not give yet. A command
  // taken in cycle n executes in cycle n + EXECUTE_DELAY, its action pulses
  // come PULSE_DELAY cycles after that, and the next command is taken
  // COMMAND_INTERVAL cycles after it at the earliest.
  localparam int EXECUTE_DELAY = 2;
  localparam int PULSE_DELAY = 2;
  localparam int COMMAND_INTERVAL = 4;
  localparam int CHANNEL_COUNTER_MAX = 32'h0000_FFFF;
  localparam int LINK_RESET_DELAY = 4096;
  localparam int LINK_RESET_CYCLES = 64;
  localparam int HELD_REPLIES = 4;

  // Test control
  longint unsigned cycle = 0;

  // DUT signals
  logic clk = 1'b0;
  logic rst = 1'b1;
  logic s_cmd_valid = 1'b0;
  logic s_cmd_ready;
  logic [63:0] s_cmd_data = '0;
  logic [1:0] s_cmd_port = '0;
  logic m_reply_valid;
  logic m_reply_ready = 1'b0;
  logic [40:0] m_reply_payload;
  logic m_reply_port_valid;
  logic [1:0] m_reply_port;
  logic m_reply_hold_mark;
  logic upstream_valid = 1'b0;
  logic [1:0] upstream_port = '0;
  logic upstream_change = 1'b0;
  logic [1:0] upstream_old = '0;
  logic [1:0] upstream_new = '0;
  logic hold_active = 1'b0;
  logic [3:0] port_locked = '0;
  logic [1:0] epoch = '0;
  logic [31:0] now = '0;
  logic failover_event = 1'b0;
  logic fine_active = 1'b0;
  logic [6:0] cfg_chip_id;
  logic [1:0] cfg_readout;
  logic cfg_src_self;
  logic cfg_src_cross;
  logic cfg_src_periodic;
  logic cfg_src_inject;
  logic [3:0] cfg_failover_mask;
  logic cfg_hold;
  logic route_write;
  logic [3:0] cfg_command_mask;
  logic [3:0] cfg_cmd_enable;
  logic [7:0] cfg_port_mode;
  logic [3:0] port_soft_reset;
  logic [31:0] cfg_weight;
  logic [4:0] cfg_hop_limit;
  logic [7:0] cfg_lock_errors;
  logic [15:0] cfg_lock_window;
  logic [7:0] cfg_lock_commas;
  logic [15:0] cfg_horizon;
  logic [13:0] cfg_latency;
  logic [12:0] cfg_pre;
  logic [15:0] cfg_post;
  logic [7:0] cfg_holdoff;
  logic [1:0] cfg_samples;
  logic [7:0] cfg_conv_timeout;
  logic [31:0] cfg_period;
  logic [31:0] cfg_inj_time;
  logic [31:0] cfg_sync_base;
  logic [7:0] cfg_inj_code;
  logic [1:0] cfg_inj_fine;
  logic cfg_fine;
  logic cfg_delta;
  logic [63:0] cfg_inj_mask;
  logic [63:0] cfg_ch_enable;
  logic [10:0] cfg_run_room;
  logic [3:0] probe_request;
  logic probe_all_request;
  logic clear_counters;
  logic [63:0] fe_channel_enable;
  logic [255:0] fe_threshold_trim;
  logic [7:0] fe_test_pulse_level;
  logic [63:0] ch_hit_event = '0;
  logic [63:0] ch_drop_event = '0;
  logic [63:0] ch_timeout_event = '0;
  logic [63:0] ch_late_done_event = '0;
  logic [63:0] fine_event = '0;
  logic [127:0] fine_event_q = '0;
  logic [6:0] chip_events = '0;  // buf_drop, trig accepted/late/busy/missed, sync, stale
  logic [31:0] last_delta = '0;
  logic [3:0] port_events[13];  // per-port counter inputs in register order, xoff_wait at 7
  logic [71:0] port_delay = '0;
  logic [31:0] port_drift = '0;
  logic [3:0] port_stale = '0;
  logic [15:0] fifo_level = '0;
  logic [11:0] cmdq_level = '0;

  // Per-port counter inputs in the order of the per-port register block
  localparam int PORT_COUNTER_INDEX[13] = '{0, 1, 2, 3, 4, 5, 6, 7, 10, 11, 12, 13, 15};

  nbk_config dut (
      .clk                (clk),
      .rst                (rst),
      .s_cmd_valid        (s_cmd_valid),
      .s_cmd_ready        (s_cmd_ready),
      .s_cmd_data         (s_cmd_data),
      .s_cmd_port         (s_cmd_port),
      .m_reply_valid      (m_reply_valid),
      .m_reply_ready      (m_reply_ready),
      .m_reply_payload    (m_reply_payload),
      .m_reply_port_valid (m_reply_port_valid),
      .m_reply_port       (m_reply_port),
      .m_reply_hold_mark  (m_reply_hold_mark),
      .upstream_valid     (upstream_valid),
      .upstream_port      (upstream_port),
      .upstream_change    (upstream_change),
      .upstream_old       (upstream_old),
      .upstream_new       (upstream_new),
      .hold_active        (hold_active),
      .port_locked        (port_locked),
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
      .fe_channel_enable  (fe_channel_enable),
      .fe_threshold_trim  (fe_threshold_trim),
      .fe_test_pulse_level(fe_test_pulse_level),
      .ch_hit_event       (ch_hit_event),
      .ch_drop_event      (ch_drop_event),
      .ch_timeout_event   (ch_timeout_event),
      .ch_late_done_event (ch_late_done_event),
      .fine_event         (fine_event),
      .fine_event_q       (fine_event_q),
      .buf_drop_event     (chip_events[0]),
      .trig_accepted_event(chip_events[1]),
      .trig_late_event    (chip_events[2]),
      .trig_busy_event    (chip_events[3]),
      .trig_missed_event  (chip_events[4]),
      .sync_count_event   (chip_events[5]),
      .stale_event        (chip_events[6]),
      .last_delta         (last_delta),
      .code_error_event   (port_events[0]),
      .disp_error_event   (port_events[1]),
      .crc_error_event    (port_events[2]),
      .field_error_event  (port_events[3]),
      .prbs_error_event   (port_events[4]),
      .pkt_in_event       (port_events[5]),
      .pkt_sent_event     (port_events[6]),
      .xoff_wait          (port_events[7]),
      .port_delay         (port_delay),
      .port_drift         (port_drift),
      .port_stale         (port_stale),
      .fifo_overflow_event(port_events[8]),
      .hop_kill_event     (port_events[9]),
      .lock_lost_event    (port_events[10]),
      .abort_event        (port_events[11]),
      .fifo_level         (fifo_level),
      .cmdq_level         (cmdq_level),
      .kchar_sent_event   (port_events[12])
  );

  always #5 clk = ~clk;

  // Register table of the specification: access, reset value, writable bits
  function automatic void spec_register(input byte unsigned addr, output int access,
                                        output int unsigned reset, output int unsigned mask);
    access = ACCESS_RW;
    reset  = 0;
    mask   = 32'hFFFF_FFFF;
    case (addr)
      8'h00: begin
        access = ACCESS_RO;
        reset  = 32'h4E42_4B01;
      end
      8'h01: begin
        reset = 32'h7E;
        mask  = 32'h7F;
      end
      8'h02: begin
        reset = 32'h4;
        mask  = 32'h17F;
      end
      8'h03: access = ACCESS_WO;
      8'h04: mask = 32'h10F;
      8'h05: mask = 32'hF;
      8'h06: begin
        reset = 32'hF;
        mask  = 32'hF;
      end
      8'h07: mask = 32'hFF;
      8'h08: begin
        reset = 32'h10_0000;
        mask  = 32'hFF_FFFF;
      end
      8'h09: access = ACCESS_WO;
      8'h0A: reset = 32'h0101_0101;
      8'h0B: begin
        reset = 32'h1F;
        mask  = 32'h1F;
      end
      8'h0C: reset = 32'h0401_0008;
      8'h0D: begin
        reset = 32'h100;
        mask  = 32'hFFFF;
      end
      8'h0E: begin
        reset = 32'h400;
        mask  = 32'h3FFF;
      end
      8'h0F: begin
        reset = 32'h40;
        mask  = 32'h1FFF;
      end
      8'h10: begin
        reset = 32'h40;
        mask  = 32'hFFFF;
      end
      8'h11: begin
        reset = 32'h4;
        mask  = 32'hFF;
      end
      8'h12: mask = 32'h3;
      8'h13: begin
        reset = 32'h30;
        mask  = 32'hFF;
      end
      8'h14: reset = 32'h1_0000;
      8'h15, 8'h17, 8'h18, 8'h1F, 8'h39: ;
      8'h16: mask = 32'h3FF;
      8'h1B: mask = 32'hFF;
      8'h19, 8'h1A: reset = 32'hFFFF_FFFF;
      8'h1C: begin
        reset = 32'h10;
        mask  = 32'h7FF;
      end
      8'h1D, 8'h1E: access = ACCESS_RO;
      8'h20, 8'h21, 8'h22, 8'h23, 8'h24, 8'h25, 8'h26, 8'h27: ;
      8'h28: mask = 32'h3F;
      8'h29, 8'h2A, 8'h2B, 8'h2C: access = ACCESS_RO;
      8'h30, 8'h31, 8'h32, 8'h33, 8'h34, 8'h35, 8'h36, 8'h37, 8'h38: access = ACCESS_RO;
      8'h3A: mask = 32'h13F;
      8'h3C, 8'h3D, 8'h3E, 8'h3F: access = ACCESS_RO;
      default: access = (addr >= 8'h40 && addr <= 8'h7F) ? ACCESS_RO : ACCESS_NONE;
    endcase
    if (access != ACCESS_RW) mask = 0;
  endfunction

  // Reference model
  int unsigned           model_reg                 [256];
  int unsigned           chip_count                [  7];
  int unsigned           port_count                [  4] [16];
  int unsigned           channel_count             [ 64] [ 4];
  int unsigned           fine_count                [  4];
  bit                    model_failover_seen;
  bit                    model_upstream_valid_prev;
  int unsigned           model_test_left;
  longint unsigned       link_pending              [  4];
  longint unsigned       link_from                 [  4];
  longint unsigned       link_until                [  4];
  bit                    expect_route_write;
  bit              [3:0] expect_probe;
  bit                    expect_probe_all;
  bit                    expect_clear;

  // Hold: refusals, the releasing write and the replies held back
  int unsigned           model_refused;
  bit                    model_released;
  bit                    model_held_prev;
  int                    held_period;
  longint unsigned       replace_due;

  // Action pulses of the commands executed in the last cycles, newest first
  typedef struct packed {
    bit route_write;
    bit [3:0] probe;
    bit probe_all;
    bit clear;
  } pulses_t;
  pulses_t planned_pulses[PULSE_DELAY];

  typedef struct {
    bit [40:0] payload;
    bit port_valid;
    bit [1:0] port;
    bit hold_mark;
    bit [3:0] link_reset;
    bit held;
    int period;
    bit releasing;
  } reply_t;
  reply_t expected_replies[$];

  typedef struct {
    bit write;
    byte unsigned addr;
    int unsigned data;
    bit [1:0] port;
    bit held;
    bit refused;
  } command_t;
  command_t        command_queue      [$];

  bit              random_ready = 0;
  bit              block_ready = 0;
  bit              random_events = 0;
  int unsigned     event_percent = 30;
  longint unsigned replies_seen = 0;

  task automatic fail(input string message);
    nbk_tb_pkg::tb_error($sformatf("cycle %0d: %s", cycle, message));
  endtask

  task automatic check_equal(input string what, input longint unsigned seen,
                             input longint unsigned expected);
    nbk_tb_pkg::tb_check(seen === expected, $sformatf(
                         "cycle %0d: %s: seen %h, expected %h", cycle, what, seen, expected));
  endtask

  function automatic int unsigned saturating_add(input int unsigned value, input bit increment,
                                                 input int unsigned limit);
    return (increment && value < limit) ? value + 1 : value;
  endfunction

  // Value of a register as the specification defines it, in the current cycle
  function automatic void model_read(input byte unsigned addr, output int unsigned value,
                                     output bit error);
    int          access;
    int unsigned reset;
    int unsigned mask;
    int          port;
    int          index;
    spec_register(addr, access, reset, mask);
    error = (access == ACCESS_NONE);
    value = 0;
    if (access == ACCESS_RW) value = model_reg[addr];
    case (addr)
      ADDR_ID_CODE: value = 32'h4E42_4B01;
      ADDR_ROUTE:
      value = model_reg[addr] | (32'(upstream_port) << 12) | (32'(upstream_valid) << 14);
      ADDR_STATUS: value = {24'd0, model_failover_seen, hold_active, epoch, port_locked};
      ADDR_TIME: value = now;
      ADDR_LAST_DELTA: value = last_delta;
      ADDR_HOLD_REFUSED: value = model_refused;
      ADDR_MODE: value = model_reg[addr] | (32'(fine_active) << 7);
      default: ;
    endcase
    if (addr >= ADDR_FINE_COUNT && addr <= ADDR_FINE_COUNT + 3) begin
      value = fine_count[addr-ADDR_FINE_COUNT];
    end
    if (addr >= ADDR_CH_HITS && addr <= ADDR_CH_HITS + 3) begin
      value = channel_count[model_reg[ADDR_CH_SELECT]][addr-ADDR_CH_HITS];
    end
    if (addr >= ADDR_BUF_DROPS && addr < ADDR_LAST_DELTA) value = chip_count[addr-ADDR_BUF_DROPS];
    if (addr >= ADDR_PORT_BASE && addr <= 8'h7F) begin
      port  = (addr - ADDR_PORT_BASE) / 16;
      index = (addr - ADDR_PORT_BASE) % 16;
      case (index)
        8:       value = {13'd0, port_stale[port], port_delay[18*port+:18]};
        9:       value = 32'(port_drift[8*port+:8]);
        14:      value = {25'd0, cmdq_level[3*port+:3], fifo_level[4*port+:4]};
        default: value = port_count[port][index];
      endcase
    end
  endfunction

  // Expected reply of a command executed in this cycle, and the model update
  task automatic model_execute(input command_t command, inout int unsigned next_reg[256],
                               inout bit clear_now);
    int          access;
    int unsigned reset;
    int unsigned mask;
    int unsigned value;
    bit          error;
    reply_t      reply;
    spec_register(command.addr, access, reset, mask);
    model_read(command.addr, value, error);
    reply.hold_mark  = 0;
    reply.link_reset = 0;
    reply.held       = command.held;
    reply.period     = held_period;
    reply.releasing  = command.held && command.write && command.addr == ADDR_ROUTE &&
        !command.data[8];
    reply.port       = command.port;
    reply.port_valid = !upstream_valid;
    if (command.write) begin
      case (access)
        ACCESS_RW: begin
          value = command.data & mask;
          if (command.addr == ADDR_PORT_MODE && model_reg[ADDR_PORT_TEST_TIME] == 0) value = 0;
          next_reg[command.addr] = value;
          if (command.addr == ADDR_MODE) value |= 32'(fine_active) << 7;
          if (command.addr == ADDR_ROUTE) begin
            value           = value | (32'(upstream_port) << 12) | (32'(upstream_valid) << 14);
            reply.hold_mark = command.data[8] && !command.held;
            if (command.data[3:0] != 0) reply.port_valid = 0;
          end
        end
        ACCESS_WO: value = 0;
        default:   ;
      endcase
      if (command.addr == ADDR_ACTION) begin
        planned_pulses[0].probe     = command.data[3:0];
        planned_pulses[0].probe_all = command.data[5];
        clear_now                   = command.data[4];
      end
      if (command.addr == ADDR_LINK_RESET) reply.link_reset = command.data[3:0];
      if (command.addr == ADDR_ROUTE) planned_pulses[0].route_write = 1;
    end
    reply.payload = {command.addr, value, error};

    // The release reply goes ahead of the replies held in this hold
    if (reply.releasing) begin
      int position = expected_replies.size();
      foreach (expected_replies[i]) begin
        if (position == expected_replies.size() && expected_replies[i].held &&
            !expected_replies[i].releasing && expected_replies[i].period == held_period) begin
          position = i;
        end
      end
      expected_replies.insert(position, reply);
      replace_due = cycle + 1;
    end else begin
      expected_replies.push_back(reply);
    end
  endtask

  function automatic int held_waiting();
    int count = 0;
    foreach (expected_replies[i]) if (expected_replies[i].held && !expected_replies[i].releasing) count++;
    return count;
  endfunction

  // Commands taken and not yet executed, with their execute cycles
  command_t              in_flight    [  $];
  longint unsigned       in_flight_due[  $];

  // Scoreboard, updated at every edge with the values of the cycle ending
  command_t              live_command;
  bit                    live;
  int unsigned           next_reg     [256];
  bit              [3:0] enable_moved;

  always @(posedge clk) begin
    if (rst) begin
      cycle <= 0;
    end else begin
      bit clear_now;
      bit held_now;
      bit released_next;
      bit refused_now;
      clear_now = 0;
      refused_now = 0;
      next_reg  = model_reg;

      for (int i = PULSE_DELAY - 1; i > 0; i--) planned_pulses[i] = planned_pulses[i-1];
      planned_pulses[0] = '0;

      // Held state of this cycle, and the refusal decided the cycle after the take
      held_now = model_reg[ADDR_ROUTE][8] || (hold_active && !model_released);
      if (held_now && !model_held_prev) held_period++;
      model_held_prev = held_now;
      if (in_flight.size() != 0 && in_flight_due[0] == cycle + 1) begin
        in_flight[0].refused = in_flight[0].held && held_waiting() == HELD_REPLIES &&
            !(in_flight[0].write && in_flight[0].addr == ADDR_ROUTE && !in_flight[0].data[8]);
      end

      // Command taken in this cycle
      if (s_cmd_valid && s_cmd_ready) begin
        command_t taken;
        taken.write   = s_cmd_data[48];
        taken.addr    = s_cmd_data[47:40];
        taken.data    = s_cmd_data[39:8];
        taken.port    = s_cmd_port;
        taken.held    = held_now;
        taken.refused = 0;
        in_flight.push_back(taken);
        in_flight_due.push_back(cycle + EXECUTE_DELAY);
      end

      // Command executed in this cycle
      live = 0;
      released_next = model_released && hold_active;
      if (in_flight.size() != 0 && in_flight_due[0] == cycle) begin
        live         = 1;
        live_command = in_flight.pop_front();
        void'(in_flight_due.pop_front());
        if (live_command.refused) begin
          refused_now = 1;
          live = 0;
        end else begin
          model_execute(live_command, next_reg, clear_now);
          if (live_command.held && live_command.write &&
              live_command.addr == ADDR_ROUTE && !live_command.data[8]) begin
            released_next = 1;
          end
        end
      end
      planned_pulses[0].clear = clear_now;

      // Pulses due in the next cycle
      expect_route_write      = planned_pulses[PULSE_DELAY-1].route_write;
      expect_probe            = planned_pulses[PULSE_DELAY-1].probe;
      expect_probe_all        = planned_pulses[PULSE_DELAY-1].probe_all;
      expect_clear            = planned_pulses[PULSE_DELAY-1].clear;

      // Command enables follow the upstream port
      enable_moved            = next_reg[ADDR_CMD_ENABLE][3:0];
      if (upstream_change && model_upstream_valid_prev && enable_moved[upstream_old]) begin
        enable_moved[upstream_old] = 0;
        enable_moved[upstream_new] = 1;
      end
      next_reg[ADDR_CMD_ENABLE] = 32'(enable_moved);
      if (live && live_command.write && live_command.addr == ADDR_CMD_ENABLE) begin
        expected_replies[$].payload[32:1] = 32'(enable_moved);
      end

      // Port test time
      if (live && live_command.write && live_command.addr == ADDR_PORT_MODE) begin
        model_test_left = model_reg[ADDR_PORT_TEST_TIME];
      end else if (model_test_left != 0) begin
        model_test_left--;
        if (model_test_left == 0) next_reg[ADDR_PORT_MODE] = 0;
      end
      model_upstream_valid_prev = upstream_valid;

      // Counters, a clear in this cycle comes before the events of this cycle
      for (int i = 0; i < 7; i++) begin
        chip_count[i] = saturating_add(clear_now ? 0 : chip_count[i], chip_events[i], '1);
      end
      for (int p = 0; p < 4; p++) begin
        for (int i = 0; i < 13; i++) begin
          port_count[p][PORT_COUNTER_INDEX[i]] = saturating_add(
              clear_now ? 0 : port_count[p][PORT_COUNTER_INDEX[i]], port_events[i][p], '1);
        end
      end
      for (int c = 0; c < 64; c++) begin
        channel_count[c][0] = saturating_add(clear_now ? 0 : channel_count[c][0], ch_hit_event[c],
                                             CHANNEL_COUNTER_MAX);
        channel_count[c][1] = saturating_add(clear_now ? 0 : channel_count[c][1], ch_drop_event[c],
                                             CHANNEL_COUNTER_MAX);
        channel_count[c][2] = saturating_add(clear_now ? 0 : channel_count[c][2],
                                             ch_timeout_event[c], CHANNEL_COUNTER_MAX);
        channel_count[c][3] = saturating_add(clear_now ? 0 : channel_count[c][3],
                                             ch_late_done_event[c], CHANNEL_COUNTER_MAX);
      end
      for (int q = 0; q < 4; q++) begin
        int unsigned hits;
        hits = 0;
        for (int c = 0; c < 64; c++) begin
          if (fine_event[c] && fine_event_q[2*c+:2] == 2'(q) &&
              (model_reg[ADDR_FINE_SELECT][8] || model_reg[ADDR_FINE_SELECT][5:0] == 6'(c))) begin
            hits++;
          end
        end
        if (clear_now) fine_count[q] = 0;
        fine_count[q] = (fine_count[q] > 32'hFFFF_FFFF - hits) ? 32'hFFFF_FFFF : fine_count[q] + hits;
      end
      model_failover_seen = (model_failover_seen && !clear_now) || failover_event;
      model_refused = saturating_add(clear_now ? 0 : model_refused, refused_now, '1);
      model_released = released_next;

      // Replies leaving in this cycle
      if (m_reply_valid && m_reply_ready) begin
        replies_seen++;
        if (expected_replies.size() == 0) begin
          fail("reply with no command outstanding");
        end else begin
          reply_t expected;
          expected = expected_replies.pop_front();
          check_equal($sformatf("reply payload, address %h", expected.payload[40:33]),
                      m_reply_payload, expected.payload);
          check_equal($sformatf("reply port valid, address %h", expected.payload[40:33]),
                      m_reply_port_valid, expected.port_valid);
          if (expected.port_valid) begin
            check_equal("reply port", m_reply_port, expected.port);
          end
          check_equal($sformatf("reply hold mark, address %h", expected.payload[40:33]),
                      m_reply_hold_mark, expected.hold_mark);
          for (int p = 0; p < 4; p++) begin
            if (expected.link_reset[p]) link_pending[p] = cycle + LINK_RESET_DELAY;
          end
        end
      end

      // A release reply still waiting when a newer one arrives is replaced
      if (replace_due == cycle) begin
        automatic int newest = -1;
        foreach (expected_replies[i]) if (expected_replies[i].releasing) newest = i;
        foreach (expected_replies[i]) begin
          if (expected_replies[i].releasing && i != newest) begin
            expected_replies.delete(i);
            break;
          end
        end
      end

      // Soft link resets start when their wait ends
      for (int p = 0; p < 4; p++) begin
        if (link_pending[p] != 0 && link_pending[p] == cycle + 1) begin
          if (!(cycle + 1 < link_until[p] && cycle + 1 >= link_from[p])) link_from[p] = cycle + 1;
          link_until[p]   = cycle + 1 + LINK_RESET_CYCLES;
          link_pending[p] = 0;
        end
      end

      model_reg <= next_reg;
      cycle     <= cycle + 1;
    end
  end

  // Outputs against the model, in the middle of every cycle
  always @(negedge clk) begin
    if (!rst) begin
      bit [255:0] trims;
      bit [  3:0] reset_expected;
      for (int k = 0; k < 8; k++) trims[32*k+:32] = model_reg[ADDR_TRIM+k];
      for (int p = 0; p < 4; p++) begin
        reset_expected[p] = (cycle >= link_from[p]) && (cycle < link_until[p]);
      end
      check_equal("cfg_chip_id", cfg_chip_id, model_reg[8'h01]);
      check_equal("mode outputs", {
                  cfg_delta, 1'b0, cfg_fine, cfg_src_inject, cfg_src_periodic, cfg_src_cross,
                  cfg_src_self, cfg_readout}, model_reg[8'h02]);
      check_equal("cfg_failover_mask", cfg_failover_mask, model_reg[ADDR_ROUTE][3:0]);
      check_equal("cfg_hold", cfg_hold, model_reg[ADDR_ROUTE][8]);
      check_equal("cfg_command_mask", cfg_command_mask, model_reg[ADDR_COMMAND_MASK]);
      check_equal("cfg_cmd_enable", cfg_cmd_enable, model_reg[ADDR_CMD_ENABLE]);
      check_equal("cfg_port_mode", cfg_port_mode, model_reg[ADDR_PORT_MODE]);
      check_equal("cfg_weight", cfg_weight, model_reg[8'h0A]);
      check_equal("cfg_hop_limit", cfg_hop_limit, model_reg[8'h0B]);
      check_equal("lock outputs", {cfg_lock_commas, cfg_lock_window, cfg_lock_errors},
                  model_reg[ADDR_LOCK_CFG]);
      check_equal("cfg_horizon", cfg_horizon, model_reg[8'h0D]);
      check_equal("cfg_latency", cfg_latency, model_reg[8'h0E]);
      check_equal("cfg_pre", cfg_pre, model_reg[8'h0F]);
      check_equal("cfg_post", cfg_post, model_reg[8'h10]);
      check_equal("cfg_holdoff", cfg_holdoff, model_reg[8'h11]);
      check_equal("cfg_samples", cfg_samples, model_reg[8'h12]);
      check_equal("cfg_conv_timeout", cfg_conv_timeout, model_reg[8'h13]);
      check_equal("cfg_period", cfg_period, model_reg[8'h14]);
      check_equal("cfg_inj_time", cfg_inj_time, model_reg[8'h15]);
      check_equal("cfg_sync_base", cfg_sync_base, model_reg[ADDR_SYNC_BASE]);
      check_equal("INJ_CODE outputs", {cfg_inj_fine, cfg_inj_code}, model_reg[ADDR_INJ_CODE]);
      check_equal("cfg_inj_mask", cfg_inj_mask, {model_reg[8'h18], model_reg[8'h17]});
      check_equal("cfg_ch_enable", cfg_ch_enable, {model_reg[8'h1A], model_reg[8'h19]});
      check_equal("fe_channel_enable", fe_channel_enable, {model_reg[8'h1A], model_reg[8'h19]});
      check_equal("fe_test_pulse_level", fe_test_pulse_level, model_reg[8'h1B]);
      check_equal("cfg_run_room", cfg_run_room, model_reg[8'h1C]);
      nbk_tb_pkg::tb_check(fe_threshold_trim === trims,
                           "fe_threshold_trim differs from the TRIM registers");
      check_equal("route_write", route_write, expect_route_write);
      check_equal("probe_request", probe_request, expect_probe);
      check_equal("probe_all_request", probe_all_request, expect_probe_all);
      check_equal("clear_counters", clear_counters, expect_clear);
      check_equal("port_soft_reset", port_soft_reset, reset_expected);
    end
  end

  // Stimulus drivers, all changes in the middle of the cycle
  always @(negedge clk) begin
    if (!rst) begin
      now           <= now + 1;
      m_reply_ready <= block_ready ? 1'b0 : random_ready ? ($urandom_range(99) < 60) : 1'b1;
      if (random_events) begin
        for (int c = 0; c < 64; c++) begin
          ch_hit_event[c]       <= ($urandom_range(99) < event_percent);
          ch_drop_event[c]      <= ($urandom_range(99) < event_percent);
          ch_timeout_event[c]   <= ($urandom_range(99) < event_percent);
          ch_late_done_event[c] <= ($urandom_range(99) < event_percent);
        end
        for (int i = 0; i < 7; i++) chip_events[i] <= ($urandom_range(99) < event_percent);
        for (int i = 0; i < 13; i++) begin
          for (int p = 0; p < 4; p++) port_events[i][p] <= ($urandom_range(99) < event_percent);
        end
        failover_event <= ($urandom_range(99) < 2);
        if ($urandom_range(99) < 10) begin
          port_delay  <= {$urandom, $urandom, $urandom};
          port_drift  <= $urandom;
          port_stale  <= $urandom;
          fifo_level  <= $urandom;
          cmdq_level  <= $urandom;
          last_delta  <= $urandom;
          port_locked <= $urandom;
          epoch       <= $urandom;
          hold_active <= $urandom;
        end
      end
    end
  end

  // Command driver
  always @(negedge clk) begin
    if (!rst && !direct_drive) begin
      if (s_cmd_valid && command_taken) s_cmd_valid <= 1'b0;
      if ((!s_cmd_valid || command_taken) && command_queue.size() != 0) begin
        command_t command;
        command = command_queue.pop_front();
        drive_command(command);
      end
    end
  end

  int test_mode_cycles = 0;
  int stall_cycles = 0;
  always @(negedge clk) if (cfg_port_mode != 0) test_mode_cycles++;
  always @(posedge clk) if (!rst && s_cmd_valid && !s_cmd_ready) stall_cycles++;

  bit command_taken = 0;
  bit direct_drive = 0;
  always @(posedge clk) command_taken <= s_cmd_valid && s_cmd_ready;

  task automatic drive_command(input command_t command);
    logic [63:0] packet;
    packet        = {$urandom, $urandom};
    packet[51:49] = 3'd6;
    packet[48]    = command.write;
    packet[47:40] = command.addr;
    packet[39:8]  = command.data;
    s_cmd_data  <= packet;
    s_cmd_port  <= command.port;
    s_cmd_valid <= 1'b1;
  endtask

  task automatic send(input bit write, input byte unsigned addr, input int unsigned data);
    command_t command;
    command.write = write;
    command.addr  = addr;
    command.data  = data;
    command.port  = 2'($urandom);
    command_queue.push_back(command);
  endtask

  task automatic quiet_events();
    @(negedge clk);
    ch_hit_event       <= '0;
    ch_drop_event      <= '0;
    ch_timeout_event   <= '0;
    ch_late_done_event <= '0;
    chip_events        <= '0;
    failover_event     <= 1'b0;
    for (int i = 0; i < 13; i++) port_events[i] <= '0;
    @(negedge clk);
  endtask

  task automatic drain();
    while (command_queue.size() != 0 || s_cmd_valid || in_flight.size() != 0 ||
           expected_replies.size() != 0) begin
      @(posedge clk);
    end
    @(negedge clk);
  endtask

  // One command driven in a known cycle, with an action in the same cycle
  task automatic wait_ready_cycle();
    drain();
    direct_drive = 1;
    while (!s_cmd_ready) @(negedge clk);
  endtask

  task automatic directed(input bit write, input byte unsigned addr, input int unsigned data);
    command_t command;
    command.write = write;
    command.addr  = addr;
    command.data  = data;
    command.port  = 2'($urandom);
    drive_command(command);
  endtask

  // From the cycle a directed command is taken to the middle of its execute cycle
  task automatic wait_execute();
    @(negedge clk);
    s_cmd_valid <= 1'b0;
    repeat (EXECUTE_DELAY - 1) @(negedge clk);
  endtask

  // Tests
  task automatic test_reset_values();
    for (int addr = 0; addr < 256; addr++) send(0, 8'(addr), 0);
    drain();
  endtask

  task automatic test_read_write();
    int          access;
    int unsigned reset;
    int unsigned mask;
    int unsigned patterns[3];
    for (int addr = 0; addr < 256; addr++) begin
      spec_register(8'(addr), access, reset, mask);
      if (addr == ADDR_LINK_RESET) continue;
      patterns = '{32'hFFFF_FFFF, $urandom, 32'h0};
      foreach (patterns[i]) begin
        send(1, 8'(addr), patterns[i]);
        send(0, 8'(addr), $urandom);
      end
      send(1, 8'(addr), reset);
    end
    drain();
  endtask

  // Reset value, every bit both ways, and writes to the read-only neighbours
  task automatic test_sync_base();
    int unsigned patterns[6];
    check_equal("cfg_sync_base after reset", cfg_sync_base, 0);
    send(0, ADDR_SYNC_BASE, $urandom);
    patterns = '{32'hFFFF_FFFF, 32'h0000_0000, 32'hAAAA_5555, 32'h5555_AAAA, 32'hFF00_0000, $urandom};
    foreach (patterns[i]) begin
      send(1, ADDR_SYNC_BASE, patterns[i]);
      send(0, ADDR_SYNC_BASE, $urandom);
    end
    send(1, ADDR_LAST_DELTA, 32'h1234_5678);
    send(1, ADDR_HOLD_REFUSED, 32'h1234_5678);
    send(0, ADDR_SYNC_BASE, 0);
    drain();
    check_equal("cfg_sync_base after the last write", cfg_sync_base, patterns[5]);
  endtask

  task automatic test_actions();
    for (int i = 0; i < 40; i++) begin
      send(1, ADDR_ACTION, $urandom & 32'h2F);
      send(0, ADDR_ACTION, 0);
    end
    drain();
  endtask

  task automatic test_counters();
    random_events = 1;
    for (int round = 0; round < 30; round++) begin
      send(1, ADDR_CH_SELECT, $urandom_range(63));
      for (int i = 0; i < 4; i++) send(0, ADDR_CH_HITS + 8'(i), 0);
      for (int addr = ADDR_BUF_DROPS; addr <= ADDR_LAST_DELTA; addr++) send(0, 8'(addr), 0);
      for (int addr = ADDR_PORT_BASE; addr <= 8'h7F; addr++) send(0, 8'(addr), 0);
      send(0, ADDR_STATUS, 0);
      send(0, ADDR_TIME, 0);
      if (round % 10 == 9) send(1, ADDR_ACTION, 32'h10);
      drain();
    end
    random_events = 0;
    quiet_events();
    drain();

    // A read in the cycle of an increment returns the old value
    for (int i = 0; i < 7; i++) begin
      wait_ready_cycle();
      directed(0, ADDR_BUF_DROPS + 8'(i), 0);
      wait_execute();
      chip_events[i] <= 1'b1;
      @(negedge clk);
      chip_events[i] <= 1'b0;
      direct_drive = 0;
      send(0, ADDR_BUF_DROPS + 8'(i), 0);
      drain();
    end
    for (int p = 0; p < 4; p++) begin
      wait_ready_cycle();
      directed(0, ADDR_PORT_BASE + 8'(16 * p + 5), 0);
      wait_execute();
      port_events[5][p] <= 1'b1;
      @(negedge clk);
      port_events[5][p] <= 1'b0;
      direct_drive = 0;
      send(0, ADDR_PORT_BASE + 8'(16 * p + 5), 0);
      drain();
    end
    send(1, ADDR_CH_SELECT, 17);
    wait_ready_cycle();
    directed(0, ADDR_CH_HITS, 0);
    wait_execute();
    ch_hit_event[17] <= 1'b1;
    @(negedge clk);
    ch_hit_event[17] <= 1'b0;
    direct_drive = 0;
    send(0, ADDR_CH_HITS, 0);
    drain();

    // A clear in the cycle of an increment keeps that increment
    wait_ready_cycle();
    directed(1, ADDR_ACTION, 32'h10);
    wait_execute();
    chip_events[0] <= 1'b1;
    @(negedge clk);
    chip_events[0] <= 1'b0;
    direct_drive = 0;
    send(0, ADDR_BUF_DROPS, 0);
    drain();

    // Failover seen is sticky until a counter clear
    failover_event <= 1'b1;
    @(negedge clk);
    failover_event <= 1'b0;
    repeat (20) @(negedge clk);
    send(0, ADDR_STATUS, 0);
    send(1, ADDR_ACTION, 32'h10);
    send(0, ADDR_STATUS, 0);
    drain();
    check_equal("failover seen after a clear", model_failover_seen, 0);

    // Channel counter saturation
    send(1, ADDR_CH_SELECT, 42);
    drain();
    ch_drop_event[42] <= 1'b1;
    repeat (CHANNEL_COUNTER_MAX + 10) @(negedge clk);
    ch_drop_event[42] <= 1'b0;
    send(0, ADDR_CH_HITS + 1, 0);
    drain();
    check_equal("saturated channel counter in model", channel_count[42][1], CHANNEL_COUNTER_MAX);
  endtask

  task automatic test_cmd_enable();
    send(1, ADDR_CMD_ENABLE, 32'h5);
    drain();

    // First selection is not a change
    upstream_valid  <= 1'b1;
    upstream_port   <= 2'd0;
    upstream_change <= 1'b1;
    upstream_old    <= 2'd0;
    upstream_new    <= 2'd0;
    @(negedge clk);
    upstream_change <= 1'b0;
    repeat (3) @(negedge clk);

    // Old bit set: moves
    upstream_change <= 1'b1;
    upstream_old    <= 2'd0;
    upstream_new    <= 2'd3;
    upstream_port   <= 2'd3;
    @(negedge clk);
    upstream_change <= 1'b0;
    @(negedge clk);
    check_equal("CMD_ENABLE after move 0 to 3", cfg_cmd_enable, 4'b1100);
    send(0, ADDR_CMD_ENABLE, 0);
    drain();

    // Old bit clear: stays
    upstream_change <= 1'b1;
    upstream_old    <= 2'd1;
    upstream_new    <= 2'd0;
    upstream_port   <= 2'd0;
    @(negedge clk);
    upstream_change <= 1'b0;
    @(negedge clk);
    check_equal("CMD_ENABLE after move from a disabled port", cfg_cmd_enable, 4'b1100);

    // Move in the cycle of a write applies to the written value
    wait_ready_cycle();
    directed(1, ADDR_CMD_ENABLE, 32'h2);
    wait_execute();
    upstream_change <= 1'b1;
    upstream_old    <= 2'd1;
    upstream_new    <= 2'd2;
    upstream_port   <= 2'd2;
    @(negedge clk);
    upstream_change <= 1'b0;
    direct_drive = 0;
    @(negedge clk);
    check_equal("CMD_ENABLE after write and move together", cfg_cmd_enable, 4'b0100);
    send(0, ADDR_CMD_ENABLE, 0);
    send(1, ADDR_CMD_ENABLE, 32'hF);
    drain();
    upstream_valid <= 1'b0;
    @(negedge clk);
  endtask

  task automatic test_port_mode();
    int unsigned test_time;
    test_time = 50;
    send(1, ADDR_PORT_TEST_TIME, test_time);
    drain();
    test_mode_cycles = 0;
    send(1, ADDR_PORT_MODE, 32'h96);
    repeat (test_time + 20) @(negedge clk);
    check_equal("cycles in test mode", test_mode_cycles, test_time);
    send(0, ADDR_PORT_MODE, 0);
    drain();

    // A second write restarts the test time
    test_mode_cycles = 0;
    send(1, ADDR_PORT_MODE, 32'h01);
    repeat (20) @(negedge clk);
    send(1, ADDR_PORT_MODE, 32'h20);
    repeat (test_time + 40) @(negedge clk);
    check_equal("cycles in test mode over two writes", test_mode_cycles, test_time + 20);

    // Zero test time gives no test mode
    test_mode_cycles = 0;
    send(1, ADDR_PORT_TEST_TIME, 0);
    send(1, ADDR_PORT_MODE, 32'h55);
    send(0, ADDR_PORT_MODE, 0);
    send(1, ADDR_PORT_TEST_TIME, 32'h10_0000);
    drain();
    check_equal("cycles in test mode with zero test time", test_mode_cycles, 0);
  endtask

  task automatic test_link_reset();
    random_ready = 1;
    send(1, ADDR_LINK_RESET, 32'h5);
    drain();
    random_ready = 0;
    repeat (LINK_RESET_DELAY / 2) @(negedge clk);
    send(1, ADDR_LINK_RESET, 32'h6);
    drain();
    repeat (LINK_RESET_DELAY + 2 * LINK_RESET_CYCLES) @(negedge clk);
    check_equal("port_soft_reset at the end", port_soft_reset, 0);
  endtask

  task automatic test_reply_routing();
    for (int i = 0; i < 20; i++) send(0, ADDR_CHIP_ID, 0);
    drain();
    upstream_valid <= 1'b1;
    upstream_port  <= 2'd2;
    @(negedge clk);
    for (int i = 0; i < 20; i++) send(0, ADDR_CHIP_ID, 0);
    send(1, ADDR_ROUTE, 32'h104);
    send(1, ADDR_ROUTE, 32'h004);
    drain();
    upstream_valid <= 1'b0;
    @(negedge clk);
    send(1, ADDR_ROUTE, 32'h100);
    send(1, ADDR_ROUTE, 32'h000);
    drain();
  endtask

  task automatic test_throughput();
    drain();
    random_ready = 0;
    stall_cycles = 0;
    for (int i = 0; i < 40; i++) send(0, 8'($urandom_range(8'h37)), 0);
    drain();
    check_equal("command stalls with the builder always ready", stall_cycles,
                (COMMAND_INTERVAL - 1) * 39);
  endtask

  task automatic test_backpressure();
    random_ready  = 1;
    random_events = 1;
    for (int i = 0; i < 400; i++) begin
      if ($urandom_range(1)) send(0, 8'($urandom), 0);
      else if ($urandom_range(3) == 0) send(1, 8'($urandom_range(8'h1F, 8'h08)), $urandom);
      else send(0, 8'($urandom_range(8'h7F, 8'h29)), 0);
    end
    drain();
    random_events = 0;
    random_ready  = 0;
    quiet_events();
    drain();
  endtask

  // The router's hold, as nbk_route_ctrl drives it: it rises when the hold
  // reply leaves and falls two cycles after the route_write pulse of a
  // releasing write
  bit router_model = 0;
  bit hold_pending = 0;
  always @(negedge clk) begin
    if (router_model) begin
      if (m_reply_valid && m_reply_ready && m_reply_hold_mark) hold_pending = 1;
      if (hold_pending && !m_reply_valid) begin
        hold_active  <= 1'b1;
        hold_pending = 0;
      end
      if (route_write && !cfg_hold) begin
        repeat (2) @(negedge clk);
        hold_active <= 1'b0;
      end
    end
  end

  // Commands sent while held, more than the chip keeps replies for, then
  // the releasing write. Every command must be taken, the release reply must
  // come first, then the replies of the first HELD_REPLIES held commands in
  // order, and the rest must be refused, counted and without effect.
  task automatic hold_round(input string what, input int held_commands, input int earlier,
                            input int already_held = 0);
    longint unsigned replies_before;
    int unsigned scratch_before;
    int          cycles;
    int          total;
    int          kept;
    total = held_commands + already_held;
    kept  = (total < HELD_REPLIES) ? total : HELD_REPLIES;
    replies_before = replies_seen;
    scratch_before = model_reg[ADDR_SCRATCH];
    for (int i = 0; i < held_commands; i++) begin
      case (i % 4)
        0: send(0, ADDR_SCRATCH, 0);
        1: send(1, ADDR_SCRATCH, $urandom);
        2: send(1, ADDR_ACTION, 32'h1 << (i % 4));
        default: send(0, ADDR_CHIP_ID, 0);
      endcase
    end
    cycles = 0;
    while ((command_queue.size() != 0 || s_cmd_valid || in_flight.size() != 0) && cycles < 500) begin
      @(negedge clk);
      cycles++;
    end
    check_equal({what, ": held commands all taken"}, command_queue.size() + in_flight.size(), 0);
    repeat (50) @(negedge clk);
    check_equal({what, ": replies sent while held"}, replies_seen, replies_before);
    check_equal({what, ": held replies waiting in the model"}, held_waiting(),
                kept);

    // The releasing write, then the counter and SCRATCH
    block_ready = 0;
    send(1, ADDR_ROUTE, 32'h001);
    send(0, ADDR_HOLD_REFUSED, 0);
    send(0, ADDR_SCRATCH, 0);
    drain();
    check_equal({what, ": replies after the release"}, replies_seen - replies_before,
                earlier + 1 + kept - already_held + 2 + already_held);
    check_equal({what, ": refusals counted"}, model_refused,
                total - kept);
    if (total <= 1) check_equal({what, ": SCRATCH"}, model_reg[ADDR_SCRATCH], scratch_before);
  endtask

  task automatic test_hold();
    drain();
    send(1, ADDR_ACTION, 32'h10);
    drain();
    upstream_valid <= 1'b1;
    upstream_port  <= 2'd0;
    router_model = 1;

    // Hold set by a ROUTE write, replies always taken
    send(1, ADDR_ROUTE, 32'h101);
    drain();
    while (!hold_active) @(negedge clk);
    hold_round("hold by write", 9, 0);
    while (hold_active) @(negedge clk);

    // Within the limit nothing is refused
    send(1, ADDR_ACTION, 32'h10);
    send(1, ADDR_ROUTE, 32'h101);
    drain();
    while (!hold_active) @(negedge clk);
    hold_round("hold within the limit", 3, 0);
    while (hold_active) @(negedge clk);

    // Hold by failover with the reply path stalled: the two replies from
    // before the hold leave ahead of the release reply. A third command
    // waits for room and is taken once the chip holds, so it is held.
    send(1, ADDR_ACTION, 32'h10);
    drain();
    block_ready = 1;
    send(0, ADDR_SCRATCH, 0);
    send(0, ADDR_CHIP_ID, 0);
    send(0, ADDR_TIME, 0);
    repeat (40) @(negedge clk);
    check_equal("third command waits for room", command_queue.size() + s_cmd_valid, 1);
    hold_active <= 1'b1;
    @(negedge clk);
    hold_round("hold by failover", 7, 2, 1);
    while (hold_active) @(negedge clk);

    router_model = 0;
    upstream_valid <= 1'b0;
    @(negedge clk);
  endtask

  // Fine-time fields and the code-density counters
  bit random_fine = 0;
  int unsigned fine_percent = 30;

  always @(negedge clk) begin
    if (!rst && random_fine) begin
      for (int c = 0; c < 64; c++) begin
        fine_event[c]        <= ($urandom_range(99) < fine_percent);
        fine_event_q[2*c+:2] <= 2'($urandom);
      end
    end
  end

  task automatic quiet_fine();
    random_fine = 0;
    @(negedge clk);
    fine_event <= '0;
    repeat (4) @(negedge clk);
  endtask

  // The specification lets a hit within two cycles of a FINE_SELECT write
  // count under either selection, so no event comes within four cycles of it
  task automatic fine_select(input int unsigned value);
    bit was_random;
    was_random = random_fine;
    quiet_fine();
    send(1, ADDR_FINE_SELECT, value);
    drain();
    repeat (4) @(negedge clk);
    random_fine = was_random;
  endtask

  task automatic read_fine_counts();
    for (int q = 0; q < 4; q++) send(0, ADDR_FINE_COUNT + 8'(q), 0);
  endtask

  // Channel c has q = c + shift
  function automatic bit [127:0] q_pattern(input int shift);
    bit [127:0] pattern;
    for (int c = 0; c < 64; c++) pattern[2*c+:2] = 2'(c + shift);
    return pattern;
  endfunction

  task automatic check_fine_counts(input string what, input int unsigned c0, input int unsigned c1,
                                   input int unsigned c2, input int unsigned c3);
    check_equal({what, ": FINE_COUNT0 in model"}, fine_count[0], c0);
    check_equal({what, ": FINE_COUNT1 in model"}, fine_count[1], c1);
    check_equal({what, ": FINE_COUNT2 in model"}, fine_count[2], c2);
    check_equal({what, ": FINE_COUNT3 in model"}, fine_count[3], c3);
  endtask

  task automatic clear_all_counters();
    quiet_fine();
    send(1, ADDR_ACTION, 32'h10);
    drain();
    repeat (4) @(negedge clk);
  endtask

  task automatic test_delta();
    send(1, ADDR_MODE, 32'h0000_0104);
    send(0, ADDR_MODE, 0);
    drain();
    check_equal("cfg_delta after setting MODE.delta", cfg_delta, 1);
    send(1, ADDR_MODE, 32'h0000_0004);
    send(0, ADDR_MODE, 0);
    drain();
    check_equal("cfg_delta after clearing MODE.delta", cfg_delta, 0);
  endtask

  task automatic test_fine();
    // MODE.fine is written, MODE.fine_active comes from the timing unit and
    // shows in the reply to a write as well
    send(1, ADDR_MODE, 32'hFFFF_FFC4);
    send(0, ADDR_MODE, 0);
    drain();
    check_equal("cfg_fine after setting MODE.fine", cfg_fine, 1);
    fine_active <= 1'b1;
    @(negedge clk);
    send(0, ADDR_MODE, 0);
    send(1, ADDR_MODE, 32'h0000_0004);
    send(0, ADDR_MODE, 0);
    drain();
    check_equal("cfg_fine after clearing MODE.fine", cfg_fine, 0);
    fine_active <= 1'b0;
    @(negedge clk);
    send(1, ADDR_MODE, 32'h0000_0080);
    send(0, ADDR_MODE, 0);
    send(1, ADDR_MODE, 32'h0000_0004);
    drain();

    // INJ_CODE carries the injected fine time in [9:8]
    send(1, ADDR_INJ_CODE, 32'hFFFF_FFFF);
    send(0, ADDR_INJ_CODE, 0);
    send(1, ADDR_INJ_CODE, 32'h0000_F1A5);
    send(0, ADDR_INJ_CODE, 0);
    drain();
    check_equal("cfg_inj_fine", cfg_inj_fine, 2'd1);
    check_equal("cfg_inj_code", cfg_inj_code, 8'hA5);

    // FINE_SELECT fields, then every channel
    send(1, ADDR_FINE_SELECT, 32'hFFFF_FFFF);
    send(0, ADDR_FINE_SELECT, 0);
    send(1, ADDR_FINE_SELECT, 32'h0000_02A5);
    send(0, ADDR_FINE_SELECT, 0);
    drain();
    fine_select(32'h100);

    // Every channel in one cycle, then a few in the next
    fine_event   <= '1;
    fine_event_q <= q_pattern(0);
    @(negedge clk);
    fine_event   <= 64'h8000_0400_0001_0003;
    fine_event_q <= '1;
    @(negedge clk);
    fine_event <= '0;
    repeat (6) @(negedge clk);
    read_fine_counts();
    drain();
    check_fine_counts("every channel in one cycle", 16, 16, 16, 21);

    // Channel 37 alone: its events count, those of the others never
    fine_select(37);
    fine_event   <= '1;
    fine_event_q <= q_pattern(1);
    @(negedge clk);
    fine_event   <= ~(64'd1 << 37);
    fine_event_q <= q_pattern(2);
    @(negedge clk);
    fine_event <= '0;
    repeat (6) @(negedge clk);
    read_fine_counts();
    drain();
    check_fine_counts("channel 37 alone", 16, 16, 17, 21);
    random_fine = 1;
    repeat (400) @(negedge clk);
    quiet_fine();
    read_fine_counts();
    drain();

    // A pulse without fine_event counts nothing
    fine_event_q <= '1;
    repeat (10) @(negedge clk);
    read_fine_counts();
    drain();

    // Every channel with a channel number in the register as well, random
    // events with reads while they run, and a select write that keeps the counts
    fine_select(32'h13F);
    random_fine = 1;
    for (int round = 0; round < 20; round++) begin
      read_fine_counts();
      drain();
    end
    fine_select(12);
    for (int round = 0; round < 10; round++) begin
      read_fine_counts();
      drain();
    end
    fine_select(32'h100);
    for (int round = 0; round < 10; round++) begin
      read_fine_counts();
      if (round % 3 == 2) send(1, ADDR_ACTION, 32'h10);
      drain();
    end
    quiet_fine();
    read_fine_counts();
    drain();

    // A read sees the events of every cycle before its own, those still on
    // their way to the counter included. An event in its own cycle is left
    // out and kept for the next read.
    for (int q = 0; q < 4; q++) begin
      wait_ready_cycle();
      directed(0, ADDR_FINE_COUNT + 8'(q), 0);
      fine_event   <= '1;
      fine_event_q <= q_pattern(q);
      @(negedge clk);
      s_cmd_valid  <= 1'b0;
      fine_event   <= 64'h0000_0000_00FF_0000;
      fine_event_q <= {64{2'(q)}};
      @(negedge clk);
      fine_event <= 64'h0000_0000_0000_0007;
      @(negedge clk);
      fine_event <= '0;
      direct_drive = 0;
      repeat (6) @(negedge clk);
      send(0, ADDR_FINE_COUNT + 8'(q), 0);
      drain();
    end

    // A clear drops the events before its cycle, those still on their way
    // to the counters included, and keeps those from its cycle on
    clear_all_counters();
    wait_ready_cycle();
    directed(1, ADDR_ACTION, 32'h10);
    fine_event   <= '1;
    fine_event_q <= q_pattern(0);
    @(negedge clk);
    s_cmd_valid  <= 1'b0;
    fine_event   <= 64'h0000_00FF_0000_0000;
    fine_event_q <= '0;
    @(negedge clk);
    fine_event   <= 64'h0000_0000_0000_0007;
    fine_event_q <= {64{2'd2}};
    @(negedge clk);
    fine_event   <= 64'h1F00_0000_0000_0000;
    fine_event_q <= {64{2'd3}};
    @(negedge clk);
    fine_event <= '0;
    direct_drive = 0;
    repeat (6) @(negedge clk);
    read_fine_counts();
    drain();
    check_fine_counts("after a clear among events", 0, 0, 3, 5);

    // Saturation, from values put into the counters through the hierarchy
    quiet_fine();
    dut.u_regs.u_fine_status.g_counter[0].count_reg = 32'hFFFF_FFF0;
    dut.u_regs.u_fine_status.g_counter[1].count_reg = 32'hFFFF_FFC0;
    dut.u_regs.u_fine_status.g_counter[2].count_reg = 32'hFFFF_FFBF;
    dut.u_regs.u_fine_status.g_counter[3].count_reg = 32'hFFFF_FFBE;
    fine_count = '{32'hFFFF_FFF0, 32'hFFFF_FFC0, 32'hFFFF_FFBF, 32'hFFFF_FFBE};
    repeat (4) @(negedge clk);
    read_fine_counts();
    drain();
    for (int q = 0; q < 4; q++) begin
      fine_event   <= '1;
      fine_event_q <= {64{2'(q)}};
      @(negedge clk);
    end
    fine_event <= '0;
    repeat (6) @(negedge clk);
    read_fine_counts();
    drain();
    check_fine_counts("saturated", 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFE);
    fine_event   <= 64'h3;
    fine_event_q <= {64{2'd3}};
    @(negedge clk);
    fine_event <= '0;
    repeat (6) @(negedge clk);
    read_fine_counts();
    drain();
    check_fine_counts("saturated", 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
    clear_all_counters();
    read_fine_counts();
    drain();
    check_fine_counts("cleared after saturation", 0, 0, 0, 0);
  endtask

  nbk_tb_watchdog #(.DEFAULT_CYCLES(400000)) u_watchdog (.clk(clk));

  initial begin
    string       test_name;
    int          access;
    int unsigned reset;
    int unsigned mask;
    test_name = "smoke";
    void'($value$plusargs("test=%s", test_name));
    void'($urandom(nbk_tb_pkg::tb_seed()));
    for (int p = 0; p < 13; p++) port_events[p] = '0;
    for (int addr = 0; addr < 256; addr++) begin
      spec_register(8'(addr), access, reset, mask);
      model_reg[addr] = (access == ACCESS_RW) ? reset : 0;
    end
    foreach (link_pending[p]) begin
      link_pending[p] = 0;
      link_from[p]    = 0;
      link_until[p]   = 0;
    end
    model_failover_seen       = 0;
    model_refused             = 0;
    model_released            = 0;
    model_held_prev           = 0;
    held_period               = 0;
    replace_due               = 0;
    model_upstream_valid_prev = 0;
    model_test_left           = 0;
    foreach (chip_count[i]) chip_count[i] = 0;
    foreach (port_count[p, i]) port_count[p][i] = 0;
    foreach (channel_count[c, i]) channel_count[c][i] = 0;
    foreach (fine_count[q]) fine_count[q] = 0;

    repeat (5) @(posedge clk);
    @(negedge clk);
    rst <= 1'b0;
    @(negedge clk);

    if (test_name == "sync_base") begin
      test_sync_base();
      repeat (10) @(negedge clk);
      check_equal("replies outstanding at the end", expected_replies.size(), 0);
      $display("test %s: %0d replies checked", test_name, replies_seen);
      nbk_tb_pkg::tb_finish();
    end

    if (test_name == "fine") begin
      test_fine();
      test_delta();
      repeat (10) @(negedge clk);
      check_equal("replies outstanding at the end", expected_replies.size(), 0);
      $display("test %s: %0d replies checked", test_name, replies_seen);
      nbk_tb_pkg::tb_finish();
    end

    if (test_name == "hold") begin
      test_hold();
      repeat (10) @(negedge clk);
      check_equal("replies outstanding at the end", expected_replies.size(), 0);
      $display("test %s: %0d replies checked", test_name, replies_seen);
      nbk_tb_pkg::tb_finish();
    end

    test_reset_values();
    test_read_write();
    test_actions();
    test_reply_routing();
    test_cmd_enable();
    test_port_mode();
    test_counters();
    test_link_reset();
    test_throughput();
    test_backpressure();

    repeat (10) @(negedge clk);
    check_equal("replies outstanding at the end", expected_replies.size(), 0);
    $display("test %s: %0d replies checked", test_name, replies_seen);
    nbk_tb_pkg::tb_finish();
  end

endmodule
