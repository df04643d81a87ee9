`timescale 1ps / 1ps

// Tile of ROWS x COLS chips, one controller on the north port of chip 0
module nbk_tile_tb #(
  parameter int ROWS = 2,
  parameter int COLS = 2,
  parameter int NCH = nbk_tile_pkg::NBK_NUM_CHANNELS
);
  import nbk_tile_pkg::*;

  localparam int CHIPS = ROWS * COLS;
  localparam int ROOT = 0;
  localparam int CTL_PORT = NBK_PORT_NORTH;
  localparam int LINE_CTL_DOWN = 4 * CHIPS;
  localparam int LINE_CTL_UP = 4 * CHIPS + 1;

  // -------------------------------------------------------------------
  // Clock, resets and chips
  // -------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic chip_rst_n [CHIPS];

  initial begin
    #(CLK_FIRST_EDGE);
    forever begin
      clk = 1'b1;
      #(CLK_HIGH_PS);
      clk = 1'b0;
      #(CLK_PERIOD_PS - CLK_HIGH_PS);
    end
  end

  wire [3:0] link_rx [CHIPS];
  wire [3:0] link_tx [CHIPS];
  wire [NCH-1:0] disc [CHIPS];
  wire [NCH-1:0] adc_start [CHIPS];
  wire [NCH-1:0] adc_done [CHIPS];
  wire [NCH*8-1:0] adc_code [CHIPS];
  wire [NCH-1:0] fe_channel_enable [CHIPS];
  wire [NCH*4-1:0] fe_threshold_trim [CHIPS];
  wire [7:0] fe_test_pulse_level [CHIPS];
  wire ctl_tx;
  wire ctl_rx;

  // Far end on the south edge port of the last chip, silent until a test enables it
  localparam int ROGUE_CHIP = CHIPS - 1;
  localparam int ROGUE_PORT = NBK_PORT_SOUTH;
  localparam int ROGUE_LINE = 4 * ROGUE_CHIP + ROGUE_PORT;
  localparam logic [6:0] ROGUE_ID = 7'd100;
  wire rogue_tx;
  wire rogue_line_in;
  bit rogue_listen = 0;
  rx_packet_t rogue_rx [$];

  function automatic int neighbour(int k, int p);
    int r = k / COLS;
    int c = k % COLS;
    case (p)
      NBK_PORT_NORTH: r--;
      NBK_PORT_EAST: c++;
      NBK_PORT_SOUTH: r++;
      default: c--;
    endcase
    if (r < 0 || r >= ROWS || c < 0 || c >= COLS) return -1;
    return r * COLS + c;
  endfunction

  for (genvar k = 0; k < CHIPS; k++) begin : g_chip
    wire [2:0] clk_phase;

    nbk_dll_model #(
      .PERIOD_PS(CLK_PERIOD_PS)
    ) u_dll (
      .clk(clk),
      .clk_phase(clk_phase)
    );

    // Phase controls from the package, taken at the clock edge
    int applied_mode [3] = '{PHASE_RUNNING, PHASE_RUNNING, PHASE_RUNNING};
    int applied_offset [3] = '{0, 0, 0};

    always @(posedge clk) begin
      for (int p = 1; p <= 3; p++) begin
        if (phase_offset_ps[k][p-1] != applied_offset[p-1]) begin
          u_dll.set_offset(p, phase_offset_ps[k][p-1]);
          applied_offset[p-1] = phase_offset_ps[k][p-1];
        end
        if (phase_mode[k][p-1] != applied_mode[p-1]) begin
          case (phase_mode[k][p-1])
            PHASE_STOPPED_HIGH: u_dll.stop_high(p);
            PHASE_STOPPED_LOW: u_dll.stop_low(p);
            PHASE_NEVER_STARTED: u_dll.never_start(p);
            default: u_dll.run(p);
          endcase
          applied_mode[p-1] = phase_mode[k][p-1];
        end
      end
    end

    nbk_chip #(
      .NUM_CHANNELS(NCH)
    ) u_chip (
      .clk(clk),
      .clk_phase(clk_phase),
      .rst_n(rst_n & chip_rst_n[k]),
      .disc(disc[k]),
      .adc_start(adc_start[k]),
      .adc_done(adc_done[k]),
      .adc_code(adc_code[k]),
      .link_rx(link_rx[k]),
      .link_tx(link_tx[k]),
      .fe_channel_enable(fe_channel_enable[k]),
      .fe_threshold_trim(fe_threshold_trim[k]),
      .fe_test_pulse_level(fe_test_pulse_level[k])
    );

    nbk_fe_bfm #(
      .CHIP(k),
      .NCH(NCH)
    ) u_fe (
      .clk(clk),
      .rst_n(rst_n & chip_rst_n[k]),
      .disc(disc[k]),
      .adc_start(adc_start[k]),
      .adc_done(adc_done[k]),
      .adc_code(adc_code[k])
    );

    // Every line is numbered by the receiving chip and port
    for (genvar p = 0; p < 4; p++) begin : g_port
      localparam int R = k / COLS;
      localparam int C = k % COLS;
      localparam int NR = (p == 0) ? R - 1 : (p == 2) ? R + 1 : R;
      localparam int NC = (p == 1) ? C + 1 : (p == 3) ? C - 1 : C;
      if (NR >= 0 && NR < ROWS && NC >= 0 && NC < COLS) begin : g_line
        nbk_link_line #(.LINE(4 * k + p)) u_line (
          .clk(clk),
          .din(link_tx[NR * COLS + NC][(p + 2) % 4]),
          .dout(link_rx[k][p])
        );
      end else if (k == ROOT && p == CTL_PORT) begin : g_ctl
        nbk_link_line #(.LINE(LINE_CTL_DOWN)) u_line (
          .clk(clk),
          .din(ctl_tx),
          .dout(link_rx[k][p])
        );
      end else if (k == ROGUE_CHIP && p == ROGUE_PORT) begin : g_rogue
        nbk_link_line #(.LINE(ROGUE_LINE)) u_line (
          .clk(clk),
          .din(rogue_line_in),
          .dout(link_rx[k][p])
        );
      end else begin : g_edge
        assign link_rx[k][p] = 1'b0;
      end
    end
  end

  nbk_link_line #(.LINE(LINE_CTL_UP)) u_ctl_up (
    .clk(clk),
    .din(link_tx[ROOT][CTL_PORT]),
    .dout(ctl_rx)
  );

  nbk_ctl_bfm #(.NAME("controller"), .TX_OFFSET(3)) u_ctl (
    .clk(clk),
    .link_rx(ctl_rx),
    .link_tx(ctl_tx)
  );

  // Independent receiver listening on one upward line between two chips
  localparam int MON_CHIP = (COLS > 1) ? 1 : 0;
  localparam int MON_PORT = (COLS > 1) ? ((ROWS > 1) ? NBK_PORT_SOUTH : NBK_PORT_EAST) : NBK_PORT_SOUTH;
  localparam int MON_LINE = 4 * MON_CHIP + MON_PORT;
  localparam int MON_SOURCE = (MON_PORT == NBK_PORT_SOUTH) ? MON_CHIP + COLS : MON_CHIP + 1;
  wire mon_tx_unused;

  nbk_ctl_bfm #(.NAME("monitor")) u_mon (
    .clk(clk),
    .link_rx(link_rx[MON_CHIP][MON_PORT]),
    .link_tx(mon_tx_unused)
  );
  initial begin
    u_mon.reply_enable = 0;
    u_mon.chip_lock = 1;
  end

  nbk_ctl_bfm #(.NAME("rogue")) u_rogue (
    .clk(clk),
    .link_rx(link_tx[ROGUE_CHIP][ROGUE_PORT]),
    .link_tx(rogue_tx)
  );

  // The line stays low until the first falling edge after the rogue starts a
  // character, so the chip never sees a cut character that could form a comma
  bit rogue_enable = 0;
  logic rogue_drive = 1'b0;
  int rogue_last_bit = 0;
  assign rogue_line_in = rogue_drive & rogue_tx;

  initial u_rogue.rx_active = 0;

  always @(negedge clk) begin
    if (rogue_enable && !rogue_drive && u_rogue.tx_bit == 1 && rogue_last_bit == 0) begin
      rogue_drive <= 1'b1;
      u_rogue.rx_active = 1;
    end
    rogue_last_bit <= u_rogue.tx_bit;
  end

  // -------------------------------------------------------------------
  // Topology: breadth-first tree from the root
  // -------------------------------------------------------------------

  int parent [CHIPS];
  int parent_port [CHIPS];   // port of the parent toward the chip
  int up_port [CHIPS];
  int depth [CHIPS];
  int bfs_order [$];
  logic [3:0] children [CHIPS];

  function automatic void build_tree();
    int queue [$];
    bit seen [CHIPS];
    foreach (seen[k]) begin
      seen[k] = 0;
      children[k] = '0;
    end
    queue.push_back(ROOT);
    seen[ROOT] = 1;
    parent[ROOT] = -1;
    up_port[ROOT] = CTL_PORT;
    depth[ROOT] = 0;
    bfs_order.delete();
    while (queue.size() > 0) begin
      automatic int k = queue.pop_front();
      bfs_order.push_back(k);
      for (int p = 0; p < 4; p++) begin
        automatic int j = neighbour(k, p);
        if (j < 0 || seen[j]) continue;
        seen[j] = 1;
        parent[j] = k;
        parent_port[j] = p;
        up_port[j] = (p + 2) % 4;
        depth[j] = depth[k] + 1;
        children[k][p] = 1'b1;
        queue.push_back(j);
      end
    end
  endfunction

  // Line into chip k on port p, or into the controller for k = -1
  function automatic int line_into(int k, int p);
    if (k < 0) return LINE_CTL_UP;
    if (k == ROOT && p == CTL_PORT) return LINE_CTL_DOWN;
    return 4 * k + p;
  endfunction

  function automatic int up_line_of(int k);
    return (k == ROOT) ? LINE_CTL_UP : line_into(parent[k], parent_port[k]);
  endfunction

  function automatic int down_line_of(int k);
    return line_into(k, up_port[k]);
  endfunction

  function automatic string path_of(int k);
    string s = $sformatf("chip %0d", k);
    int j = k;
    int steps = 0;
    while (j >= 0) begin
      // A bench tree with a loop would spin here in zero time, out of the watchdog's reach
      if (j >= CHIPS || steps == CHIPS) begin
        fail($sformatf("path of chip %0d: parent chain does not reach the root", k));
        return {"... ", s};
      end
      s = {$sformatf("%s -[%0d+%0dps]-> ", (parent[j] < 0) ? "controller" :
                     $sformatf("chip %0d", parent[j]), line_cycles[down_line_of(j)],
                     line_phase[down_line_of(j)]), s};
      j = parent[j];
      steps++;
    end
    return s;
  endfunction

  // -------------------------------------------------------------------
  // Controller: replies, register access and the scoreboard feed
  // -------------------------------------------------------------------

  nbk_tile_model model;
  rx_packet_t replies [$];
  longint timeout_cycles = 2000000;
  int unsigned seed = 1;
  string test_name = "tile_bootstrap_regs";
  int ctl_packets_at_clear = 0;
  int ctl_received_at_clear = 0;
  int replies_received = 0;
  int commands_sent = 0;
  int commands_unanswered = 0;

  // The monitor locks by the LOCK_CFG last written to the chip it stands for
  initial begin
    forever begin
      @(posedge clk);
      if (model != null) u_mon.lock_cfg = model.regs[MON_CHIP][NBK_REG_LOCK_CFG];
    end
  end

  // The controller's decoding follows the tree and its own receiver's losses
  int ctl_aborts_seen = 0;

  function automatic void share_tree();
    for (int k = 0; k < CHIPS; k++) begin
      model.parent_of[k] = parent[k];
      model.parent_port_of[k] = parent_port[k];
    end
  endfunction

  initial begin
    forever begin
      @(posedge clk);
      if (model != null && u_ctl.aborts != ctl_aborts_seen) begin
        ctl_aborts_seen = u_ctl.aborts;
        model.receiver_drop();
      end
      if (model != null && u_ctl.rx_q.size() > 0) share_tree();
      while (u_ctl.rx_q.size() > 0) begin
        automatic rx_packet_t p = u_ctl.rx_q.pop_front();
        if (p.crc_ok && p.kind == NBK_KIND_CTRL &&
            p.bits[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_REPLY) begin
          replies.push_back(p);
          replies_received++;
        end else if (rogue_listen && p.crc_ok && p.bits[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO] == ROGUE_ID)
          rogue_rx.push_back(p);
        else if (model != null)
          model.observe(p);
        else if (!p.crc_ok)
          fail($sformatf("bad packet at the controller: %s", packet_str(p.kind, p.bits)));
      end
    end
  end

  task automatic wait_cycles(int n);
    /*verilator no_inline_task*/
    repeat (n) @(posedge clk);
  endtask

  // Commands sent back to back; each reply is matched by source and address
  typedef struct {
    int k;
    logic [6:0] id;
    logic [6:0] alt_source;
    bit write;
    logic [7:0] addr;
    logic [31:0] data;
    logic [31:0] value;
    bit error;
    bit ok;
    longint sent_when;
    longint reply_when;
  } command_t;

  // A batch waits this long for its replies, counted from its sending
  localparam int BATCH_BASE_CYCLES = 30000;
  localparam int BATCH_CYCLES_PER_COMMAND = 2000;

  // Reply accounting. A reply is taken by the batch that sent its command, by
  // take_owed_replies for a command sent with send_owing, or by a test that
  // reads the queue itself (the route ledger, a broadcast). Any other reply
  // fails the test, at once during a batch, else at the start of the next
  // batch or at the end of the test. A reply is late when it arrives after its
  // batch has ended, because every command was answered or the bound ran out.
  // A late reply to an answered command is an extra execution, and one to an
  // unanswered command has already failed as missing.
  command_t owed [$];
  command_t unanswered [$];
  command_t missed [$];
  command_t answered [$];
  localparam int ANSWERED_KEPT = 256;

  // A command for no chip (k < 0) is answered only by its own ID
  function automatic bit is_reply_of(rx_packet_t p, command_t c);
    logic [6:0] source = p.bits[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO];
    if (p.bits[NBK_REPLY_ADDR_HI:NBK_REPLY_ADDR_LO] != c.addr) return 0;
    if (source == c.alt_source) return 1;
    if (c.k >= 0 && c.k < CHIPS) return source == model.chip_id[c.k];
    return source == c.id;
  endfunction

  function automatic bit is_owed(rx_packet_t p);
    foreach (owed[i]) if (is_reply_of(p, owed[i])) return 1;
    return 0;
  endfunction

  function automatic void note_answered(command_t c);
    answered.push_back(c);
    if (answered.size() > ANSWERED_KEPT) void'(answered.pop_front());
  endfunction

  function automatic void reject_reply(rx_packet_t p, string where);
    string kind = "unexpected reply";
    foreach (answered[i])
      if (is_reply_of(p, answered[i])) kind = "extra reply to an answered command";
    foreach (unanswered[i])
      if (is_reply_of(p, unanswered[i])) kind = "reply to a command that expects none";
    foreach (missed[i])
      if (is_reply_of(p, missed[i])) kind = "late reply to a command already failed as missing";
    fail($sformatf("%s: %s %s", where, kind, packet_str(p.kind, p.bits)));
  endfunction

  // Replies still waiting fail, except those a test owes itself
  function automatic void reject_stray_replies(string where);
    rx_packet_t kept [$];
    foreach (replies[i])
      if (is_owed(replies[i])) kept.push_back(replies[i]);
      else reject_reply(replies[i], where);
    replies = kept;
  endfunction

  function automatic void check_hops(rx_packet_t p, command_t c);
    check(p.bits[NBK_PKT_HOP_HI:NBK_PKT_HOP_LO] == 5'(depth[c.k]),
          $sformatf("chip %0d: reply with hop count %0d, expected %0d", c.k,
                    p.bits[NBK_PKT_HOP_HI:NBK_PKT_HOP_LO], depth[c.k]));
  endfunction

  // Takes every waiting reply that answers an open command of `commands`,
  // oldest command first. Owed replies stay; any other reply fails at once.
  function automatic int take_replies(ref command_t commands [$], input bit keep_others,
                                      input string where);
    rx_packet_t kept [$];
    int taken = 0;
    while (replies.size() > 0) begin
      automatic rx_packet_t p = replies.pop_front();
      automatic int found = -1;
      foreach (commands[i]) begin
        if (!commands[i].ok && is_reply_of(p, commands[i])) begin
          found = i;
          break;
        end
      end
      if (found < 0) begin
        if (keep_others || is_owed(p)) kept.push_back(p);
        else reject_reply(p, where);
        continue;
      end
      commands[found].ok = 1;
      commands[found].value = p.bits[NBK_REPLY_DATA_HI:NBK_REPLY_DATA_LO];
      commands[found].error = p.bits[NBK_REPLY_ERROR];
      commands[found].reply_when = p.when;
      taken++;
      check_hops(p, commands[found]);
    end
    replies = kept;
    return taken;
  endfunction

  function automatic void close_commands(ref command_t commands [$], input longint bound,
                                         input string where);
    foreach (commands[i]) begin
      check(commands[i].ok, $sformatf("%s: chip %0d (ID %0d): no reply to %s of register %02h within %0d cycles",
                                      where, commands[i].k, commands[i].id,
                                      commands[i].write ? "write" : "read", commands[i].addr,
                                      bound));
      if (commands[i].ok) note_answered(commands[i]);
      else missed.push_back(commands[i]);
    end
  endfunction

  task automatic run_commands(ref command_t commands [$]);
    /*verilator no_inline_task*/
    longint started;
    longint bound = longint'(BATCH_BASE_CYCLES + BATCH_CYCLES_PER_COMMAND * commands.size());
    int open = commands.size();
    reject_stray_replies("before a command batch");
    commands_sent += commands.size();
    foreach (commands[i]) begin
      commands[i].ok = 0;
      commands[i].sent_when = now_edge();
      u_ctl.send_packet(NBK_KIND_CTRL, make_command(commands[i].id, commands[i].write,
                                                    commands[i].addr, commands[i].data));
    end
    started = now_edge();
    while (open > 0 && now_edge() - started < bound) begin
      @(posedge clk);
      open -= take_replies(commands, 0, "during a command batch");
    end
    close_commands(commands, bound, "command batch");
  endtask

  // A command sent outside a batch whose reply the test takes itself
  task automatic send_owing(command_t c);
    /*verilator no_inline_task*/
    c.ok = 0;
    c.sent_when = now_edge();
    owed.push_back(c);
    commands_sent++;
    u_ctl.send_packet(NBK_KIND_CTRL, make_command(c.id, c.write, c.addr, c.data));
  endtask

  // Waits up to `limit` cycles for the reply of every command sent with
  // send_owing and takes them, in sending order. Replies of no owed command
  // are left for the next batch to reject.
  task automatic take_owed_replies(int limit, string what, ref command_t taken [$]);
    /*verilator no_inline_task*/
    longint started = now_edge();
    int open;
    taken = owed;
    owed.delete();
    open = taken.size();
    open -= take_replies(taken, 1, what);
    while (open > 0 && now_edge() - started < limit) begin
      @(posedge clk);
      open -= take_replies(taken, 1, what);
    end
    close_commands(taken, limit, what);
  endtask

  // A command whose reply the specification lets go missing, or which is
  // never executed. A reply that matches it fails the test.
  function automatic void expect_no_reply(command_t c);
    unanswered.push_back(c);
    commands_unanswered++;
  endfunction

  task automatic send_unanswered(command_t c);
    /*verilator no_inline_task*/
    expect_no_reply(c);
    u_ctl.send_packet(NBK_KIND_CTRL, make_command(c.id, c.write, c.addr, c.data));
  endtask

  // The replies that come in after the last batch, in the settle time of a
  // route change, and the owed replies that no test took. A test that reads
  // the reply queue itself counts what it owes in commands_sent.
  task automatic finish_replies();
    /*verilator no_inline_task*/
    wait_cycles(3000 + 600 * depth_max());
    foreach (owed[i])
      fail($sformatf("end of the test: the reply owed by chip %0d to its %s of register %02h was never taken",
                     owed[i].k, owed[i].write ? "write" : "read", owed[i].addr));
    owed.delete();
    reject_stray_replies("end of the test");
    check(replies_received == commands_sent,
          $sformatf("end of the test: %0d replies received for %0d commands that owe one",
                    replies_received, commands_sent));
    $display("replies: %0d received for %0d commands that owe one, %0d commands sent to get none",
             replies_received, commands_sent, commands_unanswered);
  endtask

  function automatic command_t make_cmd(int k, bit write, logic [7:0] addr, logic [31:0] data,
                                        logic [6:0] id = 7'h7F, logic [6:0] alt_source = 7'h7F);
    command_t c;
    c.k = k;
    c.id = (id == 7'h7F) ? model.chip_id[k] : id;
    c.alt_source = alt_source;
    c.write = write;
    c.addr = addr;
    c.data = data;
    c.value = '0;
    c.error = 0;
    c.ok = 0;
    return c;
  endfunction

  // One command and its reply; `alt_source` is a second reply ID to accept
  task automatic command(int k, logic [6:0] id, bit write, logic [7:0] addr, logic [31:0] data,
                         output logic [31:0] value, output bit error, output bit ok,
                         input logic [6:0] alt_source = 7'h7F);
    /*verilator no_inline_task*/
    command_t commands [$];
    commands.push_back(make_cmd(k, write, addr, data, id, alt_source));
    run_commands(commands);
    value = commands[0].value;
    error = commands[0].error;
    ok = commands[0].ok;
  endtask

  task automatic write_reg(int k, logic [7:0] addr, logic [31:0] data);
    /*verilator no_inline_task*/
    logic [31:0] value;
    bit error;
    bit ok;
    reg_access_t access = reg_access(addr);
    command(k, model.chip_id[k], 1, addr, data, value, error, ok);
    if (!ok) return;
    check(error == (access == REG_NONE),
          $sformatf("chip %0d: write %02h reply error bit %0d", k, addr, error));
    if (access == REG_RW)
      check((value & reg_mask(addr)) == (data & reg_mask(addr)),
            $sformatf("chip %0d: write %02h = %08h replied %08h", k, addr, data, value));
    if (addr == NBK_REG_MODE) check_fine_active(k, value, "MODE write reply");
    model.note_write(k, addr, data);
  endtask

  // MODE.fine_active against the value the model has in force
  function automatic void check_fine_active(int k, logic [31:0] value, string what);
    bit known;
    bit active = model.fine_at(k, now_edge(), known);
    if (known)
      check(value[NBK_MODE_FINE_ACTIVE] == active,
            $sformatf("chip %0d: %s MODE %08h, fine_active expected %0d", k, what, value, active));
  endfunction

  task automatic read_reg(int k, logic [7:0] addr, output logic [31:0] value);
    /*verilator no_inline_task*/
    bit error;
    bit ok;
    command(k, model.chip_id[k], 0, addr, 32'h0, value, error, ok);
    if (ok)
      check(error == (reg_access(addr) == REG_NONE),
            $sformatf("chip %0d: read %02h reply error bit %0d", k, addr, error));
  endtask

  task automatic expect_reg(int k, logic [7:0] addr, logic [31:0] expected,
                            logic [31:0] mask = 32'hFFFF_FFFF);
    /*verilator no_inline_task*/
    logic [31:0] value;
    read_reg(k, addr, value);
    check((value & mask) == (expected & mask),
          $sformatf("chip %0d: register %02h reads %08h, expected %08h (mask %08h)", k, addr,
                    value, expected, mask));
  endtask

  function automatic logic [7:0] port_reg(int p, logic [3:0] index);
    return NBK_REG_PORT_BASE + 8'(NBK_PORT_REG_STRIDE * p) + 8'(index);
  endfunction

  // -------------------------------------------------------------------
  // Bootstrap, probe and sync
  // -------------------------------------------------------------------

  // Reply checks of write_reg, for a write sent in a batch or owed to a test
  function automatic void check_write_reply(command_t c, string what);
    reg_access_t access = reg_access(c.addr);
    if (!c.ok) return;
    check(c.error == (access == REG_NONE),
          $sformatf("%s: chip %0d: write %02h reply error bit %0d", what, c.k, c.addr, c.error));
    if (access == REG_RW)
      check((c.value & reg_mask(c.addr)) == (c.data & reg_mask(c.addr)),
            $sformatf("%s: chip %0d: write %02h = %08h replied %08h", what, c.k, c.addr, c.data,
                      c.value));
  endfunction

  function automatic void check_write(command_t c);
    if (!c.ok) return;
    check_write_reply(c, "batch");
    model.note_write(c.k, c.addr, c.data);
  endfunction

  // Breadth-first on the default ID, without waiting for replies. Each chip's
  // CHIP_ID write is queued before the COMMAND_MASK write that opens the next
  // port, and commands along one path stay in order, so no command to ID 126
  // reaches two chips.
  task automatic bootstrap_chips(int chips [$]);
    /*verilator no_inline_task*/
    command_t commands [$];
    logic [31:0] command_mask [CHIPS];
    foreach (command_mask[k]) command_mask[k] = model.regs[k][NBK_REG_COMMAND_MASK];
    foreach (chips[i]) begin
      automatic int k = chips[i];
      if (k != ROOT) begin
        command_mask[parent[k]] |= 32'b1 << parent_port[k];
        commands.push_back(make_cmd(parent[k], 1, NBK_REG_COMMAND_MASK, command_mask[parent[k]]));
      end
      // The CHIP_ID reply may come from either ID
      model.chip_id[k] = 7'(k + 1);
      commands.push_back(make_cmd(k, 1, NBK_REG_CHIP_ID, 32'(k + 1), NBK_CHIP_ID_DEFAULT,
                                  NBK_CHIP_ID_DEFAULT));
      commands.push_back(make_cmd(k, 1, NBK_REG_ROUTE, 32'b1 << up_port[k]));
      commands.push_back(make_cmd(k, 1, NBK_REG_CMD_ENABLE, 32'b1 << up_port[k]));
    end
    run_commands(commands);
    foreach (commands[i]) check_write(commands[i]);
  endtask

  task automatic bootstrap_chip(int k);
    /*verilator no_inline_task*/
    int chips [$] = '{k};
    bootstrap_chips(chips);
  endtask

  task automatic bootstrap();
    /*verilator no_inline_task*/
    command_t commands [$];
    longint started = now_edge();
    check(bfs_order.size() == CHIPS && bfs_order[0] == ROOT,
          $sformatf("bootstrap: order of %0d chips starting at chip %0d", bfs_order.size(),
                    bfs_order[0]));
    bootstrap_chips(bfs_order);
    foreach (bfs_order[i]) commands.push_back(make_cmd(bfs_order[i], 0, NBK_REG_ROUTE, 0));
    run_commands(commands);
    foreach (commands[i]) begin
      automatic int k = commands[i].k;
      automatic logic [31:0] expected = (32'b1 << up_port[k]) | (32'(up_port[k]) << 12) |
                                        (32'b1 << 14);
      if (!commands[i].ok) continue;
      check(!commands[i].error && commands[i].value == expected,
            $sformatf("chip %0d: register %02h reads %08h error %0d, expected %08h", k,
                      NBK_REG_ROUTE, commands[i].value, commands[i].error, expected));
    end
    $display("bootstrap of %0d chips in %0d cycles", CHIPS, now_edge() - started);
  endtask

  // A probe's reply is in within 900 cycles of the action pulse, counting a
  // started group and a character on each side, two link delays, the reply
  // group and the receiver pipeline. A read reaches a chip at least 720 cycles
  // after the chip sent its ACTION reply, so this much more wait covers it.
  localparam int PROBE_SETTLE_CYCLES = 500;

  // PROBE_ALL reaches the next chip within 360 cycles (decode, a started group and a
  // character, the link), and the chip's own probe then takes up to 900
  localparam int PROBE_ALL_HOP_CYCLES = 400;
  localparam int PROBE_ALL_SETTLE_CYCLES = 1000;

  // Probe every chip's upstream port by ACTION
  task automatic probe_start();
    /*verilator no_inline_task*/
    command_t commands [$];
    foreach (bfs_order[i]) begin
      automatic int k = bfs_order[i];
      commands.push_back(make_cmd(k, 1, NBK_REG_ACTION, 32'b1 << up_port[k]));
    end
    run_commands(commands);
    foreach (commands[i]) check_write(commands[i]);
    wait_cycles(PROBE_SETTLE_CYCLES);
  endtask

  // Probe the whole tile with one write: the root probes its own upstream port and
  // sends PROBE_ALL downstream, and every chip that takes it probes its upstream port
  task automatic probe_tile();
    /*verilator no_inline_task*/
    write_reg(ROOT, NBK_REG_ACTION, (32'b1 << up_port[ROOT]) | 32'h20);
    wait_cycles(PROBE_ALL_SETTLE_CYCLES + PROBE_ALL_HOP_CYCLES * depth_max());
  endtask

  function automatic void add_delay_reads(ref command_t commands [$]);
    foreach (bfs_order[i]) begin
      automatic int k = bfs_order[i];
      commands.push_back(make_cmd(k, 0, port_reg(up_port[k], NBK_PREG_DELAY), 0));
      commands.push_back(make_cmd(k, 0, port_reg(up_port[k], NBK_PREG_DRIFT), 0));
    end
  endfunction

  // Probed delay plus drift is the line's delay, on every chip's upstream port,
  // and a probed port is not stale
  function automatic void check_delays(ref command_t commands [$]);
    foreach (commands[i]) begin
      automatic int k = commands[i].k;
      automatic logic [31:0] delay = commands[i].value;
      automatic logic [31:0] drift;
      automatic int effective;
      if (commands[i].write || commands[i].addr != port_reg(up_port[k], NBK_PREG_DELAY)) continue;
      check(i + 1 < commands.size() && commands[i + 1].k == k &&
            commands[i + 1].addr == port_reg(up_port[k], NBK_PREG_DRIFT),
            "bench: DELAY read without its DRIFT read");
      if (i + 1 >= commands.size()) continue;
      if (!commands[i].ok || !commands[i + 1].ok) continue;
      check(!commands[i].error && !commands[i + 1].error,
            $sformatf("chip %0d: DELAY or DRIFT read replied the error bit", k));
      drift = commands[i + 1].value;
      effective = int'($signed(delay[15:0])) + int'($signed(drift[7:0]));
      check(delay[17] && !delay[16] && !delay[18] && effective == line_cycles[down_line_of(k)] + 1,
            $sformatf("chip %0d port %0d: DELAY %08h DRIFT %0d, expected effective delay %0d on %s",
                      k, up_port[k], delay, $signed(drift[7:0]), line_cycles[down_line_of(k)] + 1,
                      path_of(k)));
    end
  endfunction

  // Probe every chip's upstream port and check the delay against the lines
  task automatic probe_all();
    /*verilator no_inline_task*/
    command_t commands [$];
    probe_start();
    add_delay_reads(commands);
    run_commands(commands);
    check_delays(commands);
  endtask

  // TIME read on every chip lies between the command's sending and its reply's arrival
  function automatic void add_time_reads(ref command_t commands [$]);
    foreach (bfs_order[i]) commands.push_back(make_cmd(bfs_order[i], 0, NBK_REG_TIME, 0));
  endfunction

  function automatic void check_times(string what, ref command_t commands [$]);
    foreach (commands[i]) begin
      automatic int k = commands[i].k;
      automatic bit known_low;
      automatic bit known_high;
      automatic int epoch;
      automatic logic [31:0] low;
      automatic logic [31:0] high;
      if (commands[i].write || commands[i].addr != NBK_REG_TIME || !commands[i].ok) continue;
      low = model.tile_time(k, commands[i].sent_when, known_low, epoch);
      high = model.tile_time(k, commands[i].reply_when, known_high, epoch);
      check(known_low && known_high && commands[i].value - low <= high - low,
            $sformatf("%s: chip %0d TIME %08h outside %08h..%08h", what, k, commands[i].value,
                      low, high));
    end
  endfunction

  task automatic check_time_registers(string what);
    /*verilator no_inline_task*/
    command_t commands [$];
    add_time_reads(commands);
    run_commands(commands);
    check_times(what, commands);
  endtask

  logic [6:0] sync_seq = 0;

  task automatic sync_tile(logic [15:0] correction = 16'h0);
    /*verilator no_inline_task*/
    longint commit;
    sync_seq++;
    u_ctl.send_sync(correction, sync_seq, commit);
    model.note_sync(commit, correction, sync_seq);
    wait_cycles(model.sync_guard);
  endtask

  // -------------------------------------------------------------------
  // Link delays: both directions of a link follow in steps of one cycle
  // -------------------------------------------------------------------

  int link_a [$];
  int link_b [$];

  function automatic void list_links();
    link_a.delete();
    link_b.delete();
    link_a.push_back(LINE_CTL_DOWN);
    link_b.push_back(LINE_CTL_UP);
    for (int k = 0; k < CHIPS; k++)
      for (int p = 0; p < 4; p++) begin
        automatic int j = neighbour(k, p);
        if (j > k) begin
          link_a.push_back(4 * k + p);
          link_b.push_back(4 * j + (p + 2) % 4);
        end
      end
  endfunction

  task automatic set_line_pair(int i, int cycles, int phase);
    /*verilator no_inline_task*/
    line_cycles[link_a[i]] = cycles;
    line_cycles[link_b[i]] = cycles;
    line_phase[link_a[i]] = phase;
    line_phase[link_b[i]] = phase;
  endtask

  // A phase of 0 would put the line's edges on clock edges, where the link delay
  // is either k or k + 1, so phases are drawn from 1 ps up
  function automatic int random_phase();
    return $urandom_range(1, int'(CLK_PERIOD_PS) - 1);
  endfunction

  // One step is one sample, and the picker follows it after four late or early
  // transitions. 8b10b has a transition at least every 5 bits, so that takes at
  // most 80 cycles, and we wait twice as long before the next step.
  localparam int STEP_SETTLE_CYCLES = 160;

  task automatic step_links_to(int target_cycles [$], int target_phase [$]);
    /*verilator no_inline_task*/
    bit moving = 1;
    while (moving) begin
      moving = 0;
      foreach (link_a[i]) begin
        automatic int now_cycles = line_cycles[link_a[i]];
        if (now_cycles != target_cycles[i]) begin
          set_line_pair(i, now_cycles + (target_cycles[i] > now_cycles ? 1 : -1), random_phase());
          moving = 1;
        end
      end
      if (moving) wait_cycles(STEP_SETTLE_CYCLES);
    end
    foreach (link_a[i]) set_line_pair(i, target_cycles[i], target_phase[i]);
    wait_cycles(STEP_SETTLE_CYCLES);
  endtask

  task automatic random_delays();
    /*verilator no_inline_task*/
    int cycles [$];
    int phase [$];
    foreach (link_a[i]) begin
      cycles.push_back($urandom_range(0, 12));
      phase.push_back(random_phase());
    end
    step_links_to(cycles, phase);
  endtask

  // -------------------------------------------------------------------
  // Hits
  // -------------------------------------------------------------------

  // A pulse too close to another on the same channel would merge with it: not sent
  longint pulses [CHIPS][NCH][$];

  task automatic disc_pulse(int k, int channel, longint when, int offset_ps);
    /*verilator no_inline_task*/
    foreach (pulses[k][channel][i])
      if (pulses[k][channel][i] > when - 8 && pulses[k][channel][i] < when + 8) return;
    pulses[k][channel].push_back(when);
    disc_requests[k].push_back('{channel: channel, when: when, offset_ps: offset_ps,
                                 high_cycles: 3});
    model.note_disc(k, channel, when, offset_ps);
  endtask

  function automatic int random_offset();
    return $urandom_range(1, int'(CLK_PERIOD_PS) - 1);
  endfunction

  // Random hits spread over every chip; each channel's hits far enough apart to be taken
  task automatic random_hits(int per_chip, longint first, int span);
    /*verilator no_inline_task*/
    for (int k = 0; k < CHIPS; k++) begin
      longint next_free [NCH];
      foreach (next_free[c]) next_free[c] = first;
      for (int i = 0; i < per_chip; i++) begin
        automatic int c = $urandom_range(0, NCH - 1);
        automatic longint when = first + longint'($urandom_range(0, span));
        if (when < next_free[c]) when = next_free[c];
        next_free[c] = when + 200;
        disc_pulse(k, c, when, random_offset());
      end
    end
  endtask

  // Wait until the controller has seen no packet start for a while
  task automatic drain(int extra = 0);
    /*verilator no_inline_task*/
    int last;
    wait_cycles(2000 + 600 * depth_max() + extra);
    do begin
      last = u_ctl.sops_received;
      wait_cycles(3000);
    end while (u_ctl.sops_received != last);
  endtask

  // Wait until every chip has sent `count` hit packets in this window, or `limit` cycles
  task automatic wait_hits(int count, int limit);
    /*verilator no_inline_task*/
    longint started = now_edge();
    bit waiting = 1;
    while (waiting && now_edge() - started < limit) begin
      wait_cycles(NBK_CLOCKS_PER_CHAR);
      waiting = 0;
      for (int k = 0; k < CHIPS; k++) begin
        automatic int hits = 0;
        foreach (model.seen[k][i]) if (model.seen[k][i].kind != NBK_KIND_CTRL) hits++;
        if (hits < count) waiting = 1;
      end
    end
  endtask

  // Packets that reach the controller after a window is compared and before the
  // next one starts would be cleared unseen, so their count is kept and checked
  int compared_seen [CHIPS];
  int compared_errors [CHIPS];

  function automatic void mark_compared();
    for (int k = 0; k < CHIPS; k++) begin
      compared_seen[k] = model.seen[k].size();
      compared_errors[k] = model.seen_errors[k].size();
    end
  endfunction

  function automatic void check_nothing_since_compare(string what);
    for (int k = 0; k < CHIPS; k++) begin
      for (int i = compared_seen[k]; i < model.seen[k].size(); i++)
        fail($sformatf("%s: chip %0d packet after the window was compared: %s", what, k,
                       packet_str(model.seen[k][i].kind, model.seen[k][i].bits)));
      for (int i = compared_errors[k]; i < model.seen_errors[k].size(); i++)
        fail($sformatf("%s: chip %0d error report after the window was compared: %s", what, k,
                       packet_str(model.seen_errors[k][i].kind, model.seen_errors[k][i].bits)));
    end
  endfunction

  function automatic int depth_max();
    int d = 0;
    foreach (depth[k]) if (depth[k] > d) d = depth[k];
    return d;
  endfunction

  function automatic int compare_all(string what);
    int n = 0;
    for (int k = 0; k < CHIPS; k++) n += model.compare(k, what);
    return n;
  endfunction

  function automatic void no_error_reports(string what);
    for (int k = 0; k < CHIPS; k++)
      foreach (model.seen_errors[k][i])
        fail($sformatf("%s: chip %0d error report %s", what, k,
                       packet_str(model.seen_errors[k][i].kind, model.seen_errors[k][i].bits)));
  endfunction

  // Error reports of class TRIGGER count exactly the flagged summaries, nothing else is reported
  function automatic void check_trigger_reports(string what);
    for (int k = 0; k < CHIPS; k++) begin
      int events = 0;
      foreach (model.seen_errors[k][i]) begin
        automatic logic [63:0] p = model.seen_errors[k][i].bits;
        if (p[NBK_ERR_CLASS_HI:NBK_ERR_CLASS_LO] == NBK_ERR_TRIGGER)
          events += int'(p[NBK_ERR_COUNT_HI:NBK_ERR_COUNT_LO]);
        else
          fail($sformatf("%s: chip %0d error report %s", what, k,
                         packet_str(model.seen_errors[k][i].kind, p)));
      end
      check(events == model.flagged_summaries[k],
            $sformatf("%s: chip %0d reported %0d TRIGGER events, the model flags %0d summaries",
                      what, k, events, model.flagged_summaries[k]));
    end
  endfunction

  // Common start of every test: reset with random delays, bootstrap
  task automatic reset_and_bootstrap();
    /*verilator no_inline_task*/
    foreach (link_a[i]) set_line_pair(i, $urandom_range(0, 12), random_phase());
    for (int k = 0; k < CHIPS; k++) begin
      chip_rst_n[k] = 1'b1;
      model.depth[k] = depth[k];
    end
    // A chip loads a SYNC 215 cycles after its arrival and forwards it once a
    // started group has ended, so a hop takes under 433 cycles with the link.
    // The model trusts the new time 480 cycles a hop after the commit.
    model.sync_guard = 500 + 480 * (depth_max() + 1);
    rst_n = 1'b0;
    wait_cycles(20);
    rst_n = 1'b1;
    u_ctl.send_flow_state();
    wait_cycles(1000);
    bootstrap();
  endtask

  task automatic bring_up();
    /*verilator no_inline_task*/
    build_tree();
    list_links();
    reset_and_bootstrap();
    probe_all();
  endtask

  `include "nbk_tile_tests.svh"
  `include "nbk_tile_targets.svh"
  `include "nbk_tile_modes.svh"
  `include "nbk_tile_route.svh"
  `include "nbk_tile_time.svh"
  `include "nbk_tile_buffer.svh"
  `include "nbk_tile_ports.svh"
  `include "nbk_tile_resets.svh"
  `include "nbk_tile_queue.svh"
  `include "nbk_tile_cut.svh"
  `include "nbk_tile_overflow.svh"
  `include "nbk_tile_markers.svh"
  `include "nbk_tile_fine.svh"
  `include "nbk_tile_delta.svh"
  `include "nbk_tile_periodic.svh"
  `include "nbk_tile_flush.svh"
  `include "nbk_tile_tags.svh"
  `include "nbk_tile_span.svh"
  `include "nbk_tile_errors.svh"
  `include "nbk_tile_lost.svh"
  `include "nbk_tile_cross.svh"
  `include "nbk_tile_stale.svh"
  `include "nbk_tile_burst.svh"

  function automatic bit has_prefix(string name, string prefix);
    return name.len() > prefix.len() && name.substr(0, prefix.len() - 1) == prefix;
  endfunction

  // -------------------------------------------------------------------
  // Test selection and end of run
  // -------------------------------------------------------------------

  // Progress line every +progress=N cycles. The flush is needed because a log
  // written to a file is fully buffered until the run ends.
  longint progress_cycles = 0;

  initial begin
    void'($value$plusargs("progress=%d", progress_cycles));
    if (progress_cycles > 0)
      forever begin
        wait_cycles(int'(progress_cycles));
        $display("progress: cycle %0d, %0d packets and %0d replies at the controller, checks %0d errors %0d",
                 now_edge(), u_ctl.sops_received, replies_received, check_count, error_count);
        $fflush();
      end
  end

  initial begin
    void'($value$plusargs("timeout=%d", timeout_cycles));
    wait_cycles(int'(timeout_cycles));
    $display("ERROR watchdog: %0d cycles", timeout_cycles);
    $fatal(1, "watchdog");
  end

  initial begin
    for (int k = 0; k < CHIPS; k++) chip_rst_n[k] = 1'b1;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test_name));
    void'($urandom(seed));
    model = new(CHIPS);
    void'($value$plusargs("model_skew=%d", model.stamp_skew));
    $display("test %s seed %0d tile %0d x %0d", test_name, seed, ROWS, COLS);

    // The chip resets on a fall of rst_n, and one at time 0 may go unseen, so
    // rst_n starts high and falls here, before the first edge
    #(CLK_FIRST_EDGE / 2);
    rst_n = 1'b0;
    case (test_name)
      "tile_bootstrap_regs": test_bootstrap_regs();
      "tile_align": test_align();
      "tile_stream": test_stream();
      "tile_triggered": test_triggered();
      "tile_backpressure": test_backpressure();
      "tile_bitflips": test_bitflips();
      "tile_chip_reset": test_chip_reset();
      "tile_link_reset": test_link_reset();
      "tile_sync_pending": test_sync_pending();
      "tile_probe_step": test_probe_step();
      "tile_throughput": test_throughput();
      "tile_burst": test_burst();
      "tile_modes_stream": run_modes_test("tile_modes_stream");
      "tile_modes_triggered": run_modes_test("tile_modes_triggered");
      "tile_modes_combined": run_modes_test("tile_modes_combined");
      "tile_modes_drops": run_modes_test("tile_modes_drops");
      "tile_modes_counters": run_modes_test("tile_modes_counters");
      "tile_modes_exact_latency": run_modes_test("tile_modes_exact_latency");
      "tile_modes_cross_only": run_modes_test("tile_modes_cross_only");
      "tile_modes_port_test": run_modes_test("tile_modes_port_test");
      "tile_modes_periodic": run_modes_test("tile_modes_periodic");
      "tile_route_change": test_route_change();
      "tile_failover": test_failover();
      "tile_trig_route": test_trig_route();
      "tile_repick_relock": test_repick_relock();
      "tile_hop_loop": test_hop_loop();
      "tile_long_route": test_long_route();
      "tile_route_hold_commands": test_route_hold_commands();
      "tile_route_stale_probe": test_route_stale_probe();
      default:
        if (has_prefix(test_name, "tile_time_")) run_time_test(test_name);
        else if (has_prefix(test_name, "tile_buffer_")) run_buffer_test(test_name);
        else if (has_prefix(test_name, "tile_ports_")) run_ports_test(test_name);
        else if (has_prefix(test_name, "tile_resets_")) run_resets_test(test_name);
        else if (has_prefix(test_name, "tile_queue_")) run_queue_test(test_name);
        else if (has_prefix(test_name, "tile_cut_")) run_cut_test(test_name);
        else if (has_prefix(test_name, "tile_overflow_")) run_overflow_test(test_name);
        else if (has_prefix(test_name, "tile_markers_")) run_markers_test(test_name);
        else if (has_prefix(test_name, "tile_fine_")) run_fine_test(test_name);
        else if (has_prefix(test_name, "tile_delta_")) run_delta_test(test_name);
        else if (has_prefix(test_name, "tile_periodic_")) run_periodic_test(test_name);
        else if (has_prefix(test_name, "tile_flush_")) run_flush_test(test_name);
        else if (has_prefix(test_name, "tile_tags_")) run_tags_test(test_name);
        else if (has_prefix(test_name, "tile_span_")) run_span_test(test_name);
        else if (has_prefix(test_name, "tile_errors_")) run_errors_test(test_name);
        else if (has_prefix(test_name, "tile_lost_")) run_lost_test(test_name);
        else if (has_prefix(test_name, "tile_cross_")) run_cross_test(test_name);
        else if (has_prefix(test_name, "tile_stale_")) run_stale_test(test_name);
        else if (has_prefix(test_name, "tile_burst_")) run_burst_test(test_name);
        else fail($sformatf("unknown test %s", test_name));
    endcase
    finish_replies();
    $display("checks %0d errors %0d", check_count, error_count);
    if (error_count == 0 && check_count > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
