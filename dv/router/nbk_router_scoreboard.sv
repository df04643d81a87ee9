// Router model and scoreboard: predicts every packet, queue level and status pulse
module nbk_router_scoreboard (
    input logic clk,
    input logic rst,

    input logic [  3:0] rx_sop_valid,
    input logic [  3:0] rx_pkt_valid,
    input logic [255:0] rx_pkt_data,
    input logic [  7:0] rx_pkt_kind,
    input logic [  3:0] rx_pkt_crc_ok,
    input logic [  3:0] rx_pkt_abort,
    input logic [  3:0] rx_locked,
    input logic [  3:0] port_rst,
    input logic [  3:0] rx_sop_lost,
    input logic         mode_delta,

    input logic [  3:0] m_tx_valid,
    input logic [  3:0] m_tx_ready,
    input logic [255:0] m_tx_data,
    input logic [  7:0] m_tx_kind,
    input logic [  3:0] fc_xoff,
    input logic [  3:0] fc_resend,

    input logic        s_local_valid,
    input logic        s_local_ready,
    input logic [63:0] s_local_data,
    input logic [ 1:0] s_local_kind,
    input logic        s_local_port_valid,
    input logic [ 1:0] s_local_port,
    input logic        s_local_hold_mark,

    input logic        m_cmd_valid,
    input logic        m_cmd_ready,
    input logic [63:0] m_cmd_data,
    input logic [ 1:0] m_cmd_port,

    input logic [6:0] chip_id,
    input logic [3:0] failover_mask,
    input logic       hold,
    input logic       route_write,
    input logic [3:0] command_mask,
    input logic [3:0] cmd_enable,
    input logic [4:0] hop_limit,

    input logic [ 1:0] upstream_port,
    input logic        upstream_valid,
    input logic        hold_active,
    input logic        upstream_change,
    input logic [ 1:0] upstream_old,
    input logic [ 1:0] upstream_new,
    input logic        failover_event,
    input logic [ 3:0] crc_error_event,
    input logic [ 3:0] fifo_overflow_event,
    input logic [ 3:0] hop_kill_event,
    input logic [15:0] fifo_level,
    input logic [11:0] cmdq_level
);

  import nbk_router_tb_pkg::*;
  `include "nbk_defs.vh"
  `include "nbk_tb.svh"

  typedef struct {
    packet_t packet;
    bit may_lose;  // its queue was emptied by a soft link reset
    int command;  // command-queue entry it belongs to, -1 for none
    bit hold_marker;
    bit reply;
    bit marker;  // loss marker written by the model
    bit class_free;  // losses of one cycle, so the first of them is not fixed
    int unsigned written;  // cycle the marker was written
  } entry_t;

  typedef struct {
    int port;
    int exec_left;
    int copies_left;
  } command_t;

  localparam int FC_OFF = 0;
  localparam int FC_TOLERANT = 1;
  localparam int FC_STRICT = 2;

  // Knobs set by the test
  int fc_mode = FC_TOLERANT;
  bit log_wrr = 0;
  int old_allow = 2;  // packets that may still leave on the old port after a change
  bit upstream_data_hop_kill = 0;  // count a non-command on the upstream port as a hop kill
  bit verbose = 0;

  // Expected packets by source and destination
  entry_t expected[NUM_SOURCES][NUM_DESTS][$];
  entry_t executions[4][$];
  logic [63:0] router_built[4][$];
  logic [3:0] expected_change[$];
  command_t commands[int];
  int next_command = 0;

  // Route state
  bit up_valid = 0;
  int up = 0;
  int up_old = 0;
  bit old_open = 0;
  int old_left = 0;
  bit seen_locked = 0;
  bit hold_model = 0;  // hold_active as the rules predict it
  bit hold_blocked = 0;  // nothing more may leave upstream
  bit hold_pending = 0;  // the marked reply is between the local source and the line
  bit hold_by_failover = 0;
  bit stranded = 0;  // lost with no other locked port of the mask
  bit release_first = 0;  // the next upstream packet must be the release reply
  int unreported_failovers = 0;
  int unsigned route_changed_at = 0;
  bit hold_model_last = 0;
  int unsigned hold_changed_at = 0;

  // Queues
  int data_stored[4];
  int cmd_stored[4];
  int reserved[4];  // 0 none, 1 data FIFO slot, 2 command-queue slot
  bit xoff_model[4];
  int unsigned quiet[4];
  int unsigned resend_due[4][$];
  int unsigned resend_optional[4][$];

  // Counts
  int expect_crc[4];
  int expect_overflow[4];
  int expect_hop_kill[4];
  int seen_crc[4];
  int seen_overflow[4];
  int seen_hop_kill[4];
  int expect_failovers = 0;
  int seen_failovers = 0;
  int unsigned resend_on_change = 0;  // resends for the start-of-packet that turned XOFF on
  int unsigned delivered = 0;
  int unsigned dropped = 0;
  int unsigned executed = 0;
  int unsigned cycle = 0;
  int wrr_log[$];
  int departures_on[4];

  // Loss markers
  bit pending_on[4];
  logic [3:0] pending_class[4];
  int pending_count[4];
  int unsigned pending_since[4];
  bit pending_class_free[4];
  bit pending_now[4];  // a pending loss is written in this cycle
  bit marker_read_now[4];
  bit reset_marker_due[4];
  int reset_count[4];
  int level_start[4];
  int level_start_last[4];
  logic [3:0] rx_locked_last = 0;
  int losses[4];  // losses recorded while delta coding was on
  int markers_written[4];
  int markers_out[4];
  int marker_losses_out[4];
  int markers_discarded[4];
  logic [3:0] port_rst_last = 0;
  logic [3:0] fc_xoff_last = 0;

  function automatic int lowest(logic [3:0] mask);
    for (int p = 0; p < 4; p++) if (mask[p]) return p;
    return -1;
  endfunction

  function automatic logic [3:0] locked_now();
    return rx_locked & ~port_rst;
  endfunction

  function automatic void clear();
    foreach (expected[s, d]) expected[s][d].delete();
    foreach (executions[p]) executions[p].delete();
    foreach (router_built[p]) router_built[p].delete();
    expected_change.delete();
    commands.delete();
    foreach (command_order[p]) command_order[p].delete();
    for (int p = 0; p < 4; p++) begin
      data_stored[p] = 0;
      cmd_stored[p]  = 0;
      reserved[p]    = 0;
      xoff_model[p]  = 0;
      quiet[p]       = 0;
      resend_due[p].delete();
      resend_optional[p].delete();
      pending_on[p]       = 0;
      reset_marker_due[p] = 0;
    end
    up_valid             = 0;
    old_open             = 0;
    seen_locked          = 0;
    hold_model           = 0;
    hold_pending         = 0;
    hold_blocked         = 0;
    hold_by_failover     = 0;
    stranded             = 0;
    release_first        = 0;
    unreported_failovers = 0;
  endfunction

  function automatic void push(int source, int dest, packet_t packet, int command = -1,
                               bit hold_marker = 0, bit reply = 0);
    entry_t entry;
    entry.packet      = packet;
    entry.may_lose    = 0;
    entry.command     = command;
    entry.hold_marker = hold_marker;
    entry.reply       = reply;
    entry.marker      = 0;
    entry.class_free  = 0;
    entry.written     = cycle;
    expected[source][dest].push_back(entry);
  endfunction

  // Each port's queue is served in order, so a command leaves only after every
  // older one of its port, even one with nothing left to do
  int command_order[4][$];

  function automatic void command_done(int id);
    int p;
    if (id < 0 || !commands.exists(id)) return;
    p = commands[id].port;
    while (command_order[p].size() != 0 && commands.exists(
        command_order[p][0]
    ) && commands[command_order[p][0]].exec_left == 0 &&
        commands[command_order[p][0]].copies_left == 0) begin
      cmd_stored[p]--;
      commands.delete(command_order[p][0]);
      void'(command_order[p].pop_front());
    end
  endfunction

  // Upstream choice at a ROUTE write
  function automatic void route_written();
    int chosen;
    if (verbose) $display("%0t: ROUTE write, mask %b, hold %0d", $time, failover_mask, hold);
    if (failover_mask == 0) return;
    chosen = lowest(failover_mask & locked_now());
    if (chosen < 0) chosen = lowest(failover_mask);
    // The reply to the releasing write goes first after an ordered hold. After
    // a failover a local packet already inside the router may go ahead of it.
    if (hold_blocked && !hold) begin
      hold_blocked     = 0;
      release_first    = !hold_by_failover;
      hold_by_failover = 0;
    end
    if (!hold && hold_model) hold_model = 0;
    stranded = 0;
    if (up_valid && chosen != up) begin
      expected_change.push_back({2'(up), 2'(chosen)});
      up_old   = up;
      // Without a hold, what the router already chose may still finish on the old port
      old_open = !release_first;
      old_left = old_allow;
    end
    if (!up_valid || chosen != up) seen_locked = 0;
    up               = chosen;
    up_valid         = 1;
    route_changed_at = cycle;
  endfunction

  function automatic void check_failover();
    int next;
    if (!up_valid) return;
    if (locked_now() [up] && !stranded) begin
      seen_locked = 1;
      return;
    end
    if (!seen_locked) return;
    next = -1;
    for (int i = 1; i <= 4; i++) begin
      int p = (up + i) % 4;
      if (failover_mask[p] && locked_now() [p] && next < 0) next = p;
    end
    // With no other locked port of the mask the chip holds on its own port
    // until a port of the mask, its own included, locks
    if (next < 0) begin
      stranded   = 1;
      hold_model = 1;
      return;
    end
    stranded = 0;
    expected_change.push_back({2'(up), 2'(next)});
    expect_failovers++;
    unreported_failovers++;
    // The flush marker is the last packet on the old port, which comes back
    // as the new one after a stranded wait
    router_built[up].push_back(make_flush(chip_id, 2'(up), 2'(next)));
    router_built[next].push_back(make_failover_report(chip_id, 2'(next), 16'(unreported_failovers)
                                 ));
    unreported_failovers = 0;
    up_old           = up;
    old_open         = 1;
    old_left         = old_allow;
    up               = next;
    hold_model       = 1;
    hold_blocked     = 1;
    hold_by_failover = 1;
    route_changed_at = cycle;
  endfunction

  function automatic void link_reset(int p);
    foreach (expected[p][DEST_UP][i])
    if (expected[p][DEST_UP][i].marker && !expected[p][DEST_UP][i].may_lose) markers_discarded[p]++;
    pending_on[p]  = 0;
    data_stored[p] = 0;
    cmd_stored[p]  = 0;
    reserved[p]    = 0;
    foreach (expected[p][d]) foreach (expected[p][d][i]) expected[p][d][i].may_lose = 1;
    foreach (expected[SRC_CMD+p][d])
    foreach (expected[SRC_CMD+p][d][i]) expected[SRC_CMD+p][d][i].may_lose = 1;
    foreach (executions[p][i]) executions[p][i].may_lose = 1;
    foreach (commands[id]) if (commands[id].port == p) commands.delete(id);
    command_order[p].delete();
    // Copies waiting for this port may be dropped or sent after the reset
    for (int s = 0; s < NUM_SOURCES; s++) begin
      foreach (expected[s][p][i]) begin
        int id;
        id                         = expected[s][p][i].command;
        expected[s][p][i].may_lose = 1;
        expected[s][p][i].command  = -1;
        if (id >= 0 && commands.exists(id)) begin
          commands[id].copies_left--;
          command_done(id);
        end
      end
    end
  endfunction

  function automatic void start_of_packet(int p);
    bit was_xoff;
    if (up_valid && p == up) reserved[p] = cmd_stored[p] < NBK_CMD_QUEUE_PACKETS ? 2 : 0;
    else reserved[p] = data_stored[p] < NBK_DATA_FIFO_PACKETS ? 1 : 0;
    was_xoff = xoff_model[p];
    update_xoff(p);
    if (fc_mode == FC_STRICT) begin
      if (was_xoff) resend_due[p].push_back(cycle + 4);
      else if (xoff_model[p]) resend_optional[p].push_back(cycle + 4);
    end
  endfunction

  function automatic void end_of_packet(int p, logic [1:0] kind, logic [63:0] data, bit crc_ok);
    packet_t packet;
    bit      is_cmd;
    bit      own;
    packet.kind = kind;
    packet.data = data;
    own         = reserved[p] == 1;
    reserved[p] = 0;
    if (verbose)
      $display(
          "%0t: port %0d receives %s%s",
          $time,
          p,
          describe(
              kind, data
          ),
          crc_ok ? "" : " with a bad CRC"
      );
    if (!crc_ok) begin
      expect_crc[p]++;
      loss(p, NBK_ERR_PACKET_CRC, own);
      return;
    end
    is_cmd = is_command(kind, data);
    if (is_cmd) begin
      bit             execute;
      bit             forward;
      logic     [3:0] dests;
      command_t       entry;
      if (!cmd_enable[p]) begin
        dropped++;
        return;
      end
      execute = chip_of(data) == chip_id || chip_of(data) == NBK_CHIP_ID_BROADCAST ||
          (!up_valid && chip_of(data) == NBK_CHIP_ID_DEFAULT);
      forward = chip_of(data) != chip_id && !(!up_valid && chip_of(data) == NBK_CHIP_ID_DEFAULT);
      dests = forward ? command_mask & ~(4'd1 << p) : 4'd0;
      if (dests != 0 && int'(hop_of(data)) + 1 > int'(hop_limit)) begin
        expect_hop_kill[p]++;
        dests = 0;
      end
      if (cmd_stored[p] >= NBK_CMD_QUEUE_PACKETS) begin
        expect_overflow[p]++;
        return;
      end
      cmd_stored[p]++;
      entry.port             = p;
      entry.exec_left        = execute ? 1 : 0;
      entry.copies_left      = $countones(dests);
      commands[next_command] = entry;
      command_order[p].push_back(next_command);
      if (execute) begin
        entry_t execution;
        execution.packet      = packet;
        execution.may_lose    = 0;
        execution.command     = next_command;
        execution.hold_marker = 0;
        execution.reply       = 0;
        execution.marker      = 0;
        execution.class_free  = 0;
        executions[p].push_back(execution);
      end
      for (int q = 0; q < 4; q++) begin
        packet_t copy;
        copy.kind = kind;
        copy.data = forwarded(kind, data);
        if (dests[q] && port_rst[q]) begin
          // A port in soft link reset is sent nothing
          push(SRC_CMD + p, q, copy);
          expected[SRC_CMD+p][q][$].may_lose = 1;
          commands[next_command].copies_left--;
        end else if (dests[q]) begin
          push(SRC_CMD + p, q, copy, next_command);
        end
      end
      command_done(next_command);
      next_command++;
    end else begin
      if (up_valid && p == up) begin
        if (upstream_data_hop_kill) expect_hop_kill[p]++;
        else dropped++;
        return;
      end
      if (int'(hop_of(data)) + 1 > int'(hop_limit)) begin
        expect_hop_kill[p]++;
        loss(p, NBK_ERR_HOP_KILL, own);
        return;
      end
      // Without a reservation, the cycle in which a pending loss is written
      // counts as a full FIFO
      if (data_stored[p] >= NBK_DATA_FIFO_PACKETS || (!own && pending_now[p])) begin
        expect_overflow[p]++;
        loss(p, NBK_ERR_FIFO_OVERFLOW, 0);
        return;
      end
      data_stored[p]++;
      packet.data = forwarded(kind, data);
      push(p, DEST_UP, packet);
    end
  endfunction

  function automatic void local_taken();
    packet_t packet;
    bit      marker;
    bit      reply;
    packet.kind = s_local_kind;
    packet.data = s_local_data;
    marker = s_local_hold_mark && hold;
    reply = s_local_kind == NBK_KIND_CTRL && s_local_data[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_REPLY;
    // Hold starts somewhere between here and the marked packet leaving the router
    if (marker) hold_pending = 1;
    if (verbose)
      $display("%0t: local source gives %s", $time, describe(s_local_kind, s_local_data));
    if (up_valid) push(SRC_LOCAL, DEST_UP, packet, -1, marker, reply);
    else if (s_local_port_valid) push(SRC_LOCAL, int'(s_local_port), packet, -1, marker, reply);
    else dropped++;
  endfunction

  function automatic bit entry_match(entry_t entry, logic [65:0] packet);
    logic [63:0] want;
    if (!entry.marker) return {entry.packet.kind, entry.packet.data} === packet;
    if (!is_marker(packet[65:64], packet[63:0])) return 0;
    want = entry.packet.data;
    if (entry.class_free)
      want[NBK_ERR_CLASS_HI:NBK_ERR_CLASS_LO] = packet[NBK_ERR_CLASS_HI:NBK_ERR_CLASS_LO];
    return seal(NBK_KIND_CTRL, want) === packet[63:0];
  endfunction

  // Finds the packet at the head of a queue, past entries that may be lost
  function automatic int find_head(ref entry_t pending[$], input logic [65:0] packet);
    foreach (pending[i]) begin
      if (entry_match(pending[i], packet)) return i;
      if (!pending[i].may_lose) return -1;
    end
    return -1;
  endfunction

  function automatic void departure(int q, logic [1:0] kind, logic [63:0] data);
    logic   [65:0] packet;
    int            source;
    int            dest;
    int            index;
    entry_t        entry;
    packet = {kind, data};
    departures_on[q]++;
    if (verbose) $display("%0t: port %0d sends %s", $time, q, describe(kind, data));

    `NBK_CHECK(crc_good(kind, data), $sformatf(
               "port %0d sends a packet with a bad CRC: %s", q, describe(kind, data)));

    if (is_router_built(kind, data)) begin
      if (router_built[q].size() != 0 && router_built[q][0] === data) begin
        void'(router_built[q].pop_front());
        `NBK_CHECK(1, "router-built packet");
        if (data[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_FLUSH) old_open = 0;
        delivered++;
      end else begin
        `NBK_ERROR($sformatf(
                   "port %0d sends an unexpected router-built packet %s (expected %s)",
                   q,
                   describe(
                       kind, data
                   ),
                   router_built[q].size() != 0 ? $sformatf(
                       "%016h", router_built[q][0]
                   ) : "none"
                   ));
      end
      return;
    end

    source = -1;
    for (int s = 0; s < NUM_SOURCES && source < 0; s++) begin
      for (int d = 0; d < NUM_DESTS && source < 0; d++) begin
        if (d != q && d != DEST_UP) continue;
        index = find_head(expected[s][d], packet);
        if (index >= 0) begin
          source = s;
          dest   = d;
        end
      end
    end
    if (source < 0) begin
      // Out of order: take it from where it waits, so that one slip is reported once
      for (int s = 0; s < NUM_SOURCES && source < 0; s++) begin
        for (int d = 0; d < NUM_DESTS && source < 0; d++) begin
          if (d != q && d != DEST_UP) continue;
          foreach (expected[s][d][i]) begin
            if (entry_match(expected[s][d][i], packet)) begin
              source = s;
              dest   = d;
              index  = i;
              break;
            end
          end
        end
      end
      if (source < 0) begin
        `NBK_ERROR($sformatf(
                   "port %0d sends %s: not expected anywhere (duplicate, corrupt or misrouted)",
                   q,
                   describe(
                       kind, data
                   )
                   ));
        return;
      end
      `NBK_ERROR($sformatf(
                 "port %0d sends %s out of order: %0d older packets of source %0d to %s still wait",
                 q,
                 describe(
                     kind, data
                 ),
                 index,
                 source,
                 dest == DEST_UP ? "upstream" : $sformatf(
                     "port %0d", dest
                 )
                 ));
      entry = expected[source][dest][index];
      expected[source][dest].delete(index);
    end else begin
      entry = expected[source][dest][index];
      for (int i = 0; i <= index; i++) void'(expected[source][dest].pop_front());
    end
    delivered++;

    if (dest == DEST_UP) begin
      bit on_new;
      bit on_old;
      on_new = up_valid && q == up;
      on_old = old_open && q == up_old && old_left > 0;
      `NBK_CHECK(on_new || on_old, $sformatf(
                 "upstream packet from source %0d leaves on port %0d, upstream is %0d: %s",
                 source,
                 q,
                 up,
                 describe(
                     kind, data
                 )
                 ));
      `NBK_CHECK(!hold_blocked || !on_new, $sformatf(
                 "packet from source %0d leaves on port %0d during hold: %s",
                 source,
                 q,
                 describe(
                     kind, data
                 )
                 ));
      if (on_old && !on_new) old_left--;
      if (release_first) begin
        `NBK_CHECK(source == SRC_LOCAL && entry.reply, $sformatf(
                   "first packet after the hold release is from source %0d, not the reply: %s",
                   source,
                   describe(
                       kind, data
                   )
                   ));
        release_first = 0;
      end
      if (entry.hold_marker) begin
        hold_blocked = 1;
        hold_pending = 0;
        hold_model   = 1;
      end
      if (source < 4 && !entry.may_lose) data_stored[source]--;
      if (entry.marker) begin
        markers_out[source]++;
        marker_losses_out[source] += marker_count(data);
        if (verbose) $display("%0t: port %0d forwards %s", $time, source, describe_marker(data));
      end
      if (log_wrr) wrr_log.push_back(source);
    end else begin
      `NBK_CHECK(1, "downstream packet");
    end
    if (entry.command >= 0 && commands.exists(entry.command)) begin
      commands[entry.command].copies_left--;
      command_done(entry.command);
    end
  endfunction

  function automatic void command_taken();
    int p;
    int index;
    p = int'(m_cmd_port);
    executed++;
    index = -1;
    foreach (executions[p][i]) begin
      if (executions[p][i].packet.data[58:8] === m_cmd_data[58:8]) begin
        index = i;
        break;
      end
      if (!executions[p][i].may_lose) break;
    end
    if (index < 0) begin
      `NBK_ERROR($sformatf(
                 "m_cmd gives %016h from port %0d, not the next command expected from that port (%0d waiting)",
                 m_cmd_data,
                 p,
                 executions[p].size()
                 ));
      return;
    end
    `NBK_CHECK(1, "command executed");
    begin
      int id;
      id = executions[p][index].command;
      for (int i = 0; i <= index; i++) void'(executions[p].pop_front());
      if (commands.exists(id)) begin
        commands[id].exec_left--;
        command_done(id);
      end
    end
  endfunction

  // Losses are recorded on every port but the upstream one while delta coding is on
  function automatic bit recording(int p);
    return mode_delta && !(up_valid && p == up);
  endfunction

  function automatic void write_marker(int p, logic [3:0] cause, int count, bit class_free);
    packet_t packet;
    packet.kind = NBK_KIND_CTRL;
    packet.data = make_marker(chip_id, cause, p, count);
    push(p, DEST_UP, packet);
    expected[p][DEST_UP][$].marker     = 1;
    expected[p][DEST_UP][$].class_free = class_free;
    data_stored[p]++;
    markers_written[p]++;
    if (verbose) $display("%0t: port %0d writes %s", $time, p, describe_marker(packet.data));
  endfunction

  function automatic int saturate(int count);
    return count > 'hFFFF ? 'hFFFF : count;
  endfunction

  function automatic void loss(int p, logic [3:0] cause, bit own);
    int last;
    if (!recording(p)) return;
    losses[p]++;
    if (verbose) $display("%0t: port %0d loses a packet, class %0d, own slot %0d", $time, p, cause, own);
    last = expected[p][DEST_UP].size() - 1;

    // Losses of one cycle have no order, so a marker that starts with two of
    // them may carry the class of either

    // Unread marker last in the FIFO: add to it
    if (last >= 0 && expected[p][DEST_UP][last].marker && !expected[p][DEST_UP][last].may_lose &&
        !marker_read_now[p]) begin
      logic [63:0] data;
      data = expected[p][DEST_UP][last].packet.data;
      data[NBK_ERR_COUNT_HI:NBK_ERR_COUNT_LO] = 16'(saturate(marker_count(data) + 1));
      if (expected[p][DEST_UP][last].written == cycle && !pending_now[p] &&
          marker_class(data) != int'(cause))
        expected[p][DEST_UP][last].class_free = 1;
      expected[p][DEST_UP][last].packet.data = seal(NBK_KIND_CTRL, data);
      return;
    end

    // Own slot: one marker, with what is pending ahead of it
    if (own) begin
      if (pending_on[p]) begin
        write_marker(p, pending_class[p], saturate(pending_count[p] + 1),
                     pending_class_free[p] || (pending_since[p] == cycle && pending_class[p] != cause));
        pending_on[p] = 0;
      end else begin
        write_marker(p, cause, 1, 0);
      end
      return;
    end

    // No slot: pending until a slot is free
    if (pending_on[p]) begin
      pending_count[p] = saturate(pending_count[p] + 1);
      if (pending_since[p] == cycle && pending_class[p] != cause) pending_class_free[p] = 1;
    end else begin
      pending_on[p]         = 1;
      pending_class[p]      = cause;
      pending_count[p]      = 1;
      pending_since[p]      = cycle;
      pending_class_free[p] = 0;
    end
  endfunction

  function automatic void update_xoff(int p);
    int data_level;
    int cmd_level;
    data_level = data_stored[p] + (reserved[p] == 1);
    cmd_level  = cmd_stored[p] + (reserved[p] == 2);
    if (data_level >= NBK_XOFF_LEVEL || cmd_level >= NBK_CMD_XOFF_LEVEL) xoff_model[p] = 1;
    else if (data_level <= NBK_XON_LEVEL && cmd_level <= NBK_CMD_XON_LEVEL) xoff_model[p] = 0;
  endfunction

  // Flow-control state, resend pulses and levels
  function automatic void check_flow(int p);
    int data_level;
    int cmd_level;
    data_level = data_stored[p] + (reserved[p] == 1);
    cmd_level  = cmd_stored[p] + (reserved[p] == 2);
    if (fc_mode == FC_OFF || port_rst[p] || quiet[p] < 4) return;
    if (fc_mode == FC_STRICT) begin
      compare_once(p, 0, int'(fc_xoff[p]), int'(xoff_model[p]), $sformatf(
                   "fc_xoff[%0d] (data %0d, commands %0d)", p, data_level, cmd_level));
      if (reserved[p] == 0) begin
        compare_once(p, 1, int'(fifo_level[4*p+:4]), data_level, $sformatf("fifo_level[%0d]", p));
        compare_once(p, 2, int'(cmdq_level[3*p+:3]), cmd_level, $sformatf("cmdq_level[%0d]", p));
      end
    end else begin
      // The router may already hold one packet of each queue outside it
      if (data_level >= NBK_XOFF_LEVEL + 1 || cmd_level >= NBK_CMD_XOFF_LEVEL + 1)
        `NBK_CHECK_EQ(fc_xoff[p], 1'b1, $sformatf(
                      "fc_xoff[%0d] (data %0d, commands %0d)", p, data_level, cmd_level));
      if (data_level <= NBK_XON_LEVEL && cmd_level <= NBK_CMD_XON_LEVEL) begin
        `NBK_CHECK_EQ(fc_xoff[p], 1'b0, $sformatf(
                      "fc_xoff[%0d] (data %0d, commands %0d)", p, data_level, cmd_level));
        if (verbose && fc_xoff[p])
          foreach (commands[id])
          if (commands[id].port == p)
            $display(
                "  command %0d of port %0d: %0d executions and %0d copies left",
                id,
                p,
                commands[id].exec_left,
                commands[id].copies_left
            );
      end
    end
  endfunction

  // A level that stays wrong is reported once, then again only after it was right
  bit mismatch_open[4][4];

  function automatic void compare_once(int p, int what, int seen, int want, string name);
    nbk_tb_pkg::check_count++;
    if (seen == want) begin
      mismatch_open[p][what] = 0;
    end else if (!mismatch_open[p][what]) begin
      mismatch_open[p][what] = 1;
      `NBK_ERROR($sformatf("%s is %0d, expected %0d", name, seen, want));
    end
  endfunction

  function automatic void check_resend(int p);
    if (fc_mode != FC_STRICT) return;
    if (fc_resend[p]) begin
      if (resend_due[p].size() != 0) void'(resend_due[p].pop_front());
      else if (resend_optional[p].size() != 0) begin
        void'(resend_optional[p].pop_front());
        resend_on_change++;
      end else
        `NBK_ERROR($sformatf("fc_resend[%0d] without a start-of-packet received in XOFF", p));
    end
    while (resend_due[p].size() != 0 && int'(cycle - resend_due[p][0]) > 0) begin
      `NBK_ERROR($sformatf("no fc_resend[%0d] for a start-of-packet received in XOFF", p));
      void'(resend_due[p].pop_front());
    end
    while (resend_optional[p].size() != 0 && int'(cycle - resend_optional[p][0]) > 0)
    void'(resend_optional[p].pop_front());
  endfunction

  always @(posedge clk) begin
    int data_before[4];
    int cmd_before [4];
    cycle <= cycle + 1;
    if (rst) begin
      clear();
    end else begin
      for (int p = 0; p < 4; p++) begin
        data_before[p] = data_stored[p] + (reserved[p] == 1);
        cmd_before[p]  = cmd_stored[p] + (reserved[p] == 2);
        level_start[p] = data_before[p];
      end

      // A marker taken by a transmitter in this cycle takes no more losses
      for (int p = 0; p < 4; p++) begin
        int last;
        marker_read_now[p] = 0;
        last               = expected[p][DEST_UP].size() - 1;
        if (last < 0 || !expected[p][DEST_UP][last].marker) continue;
        for (int q = 0; q < 4; q++)
        if (m_tx_valid[q] && m_tx_ready[q] &&
            entry_match(expected[p][DEST_UP][last], {m_tx_kind[2*q+:2], m_tx_data[64*q+:64]}))
          marker_read_now[p] = 1;
      end

      if (route_write) route_written();
      check_failover();

      for (int p = 0; p < 4; p++) begin
        pending_now[p] = 0;
        if (port_rst[p] && !port_rst_last[p]) begin
          // FIFO_LEVEL of the cycle before the reset, which does not yet
          // show the events of that cycle
          reset_marker_due[p] = recording(p);
          reset_count[p]      = level_start_last[p];
          link_reset(p);
        end
        if (port_rst[p]) continue;
        if (port_rst_last[p] && reset_marker_due[p]) begin
          write_marker(p, NBK_ERR_LOCK_LOST, reset_count[p], 0);
          reset_marker_due[p] = 0;
        end
        if (!mode_delta) pending_on[p] = 0;
        if (pending_on[p] && data_stored[p] + (reserved[p] == 1) < NBK_DATA_FIFO_PACKETS) begin
          write_marker(p, pending_class[p], pending_count[p], pending_class_free[p]);
          pending_on[p]  = 0;
          pending_now[p] = 1;
        end
        if (rx_locked_last[p] && !rx_locked[p] && !port_rst_last[p])
          loss(p, NBK_ERR_LOCK_LOST, 0);
        if (rx_pkt_abort[p]) begin
          bit own;
          own         = reserved[p] == 1;
          reserved[p] = 0;
          if (verbose) $display("%0t: port %0d aborts a packet", $time, p);
          loss(p, NBK_ERR_PACKET_ABORT, own);
        end
        if (rx_pkt_valid[p])
          end_of_packet(p, rx_pkt_kind[2*p+:2], rx_pkt_data[64*p+:64], rx_pkt_crc_ok[p]);
        if (rx_sop_lost[p]) loss(p, NBK_ERR_CODE, 0);
        if (rx_sop_valid[p]) start_of_packet(p);
      end
      port_rst_last    <= port_rst;
      rx_locked_last   <= rx_locked;
      level_start_last = level_start;

      if (s_local_valid && s_local_ready) local_taken();
      if (m_cmd_valid && m_cmd_ready) command_taken();
      for (int q = 0; q < 4; q++) begin
        if (m_tx_valid[q] && m_tx_ready[q]) departure(q, m_tx_kind[2*q+:2], m_tx_data[64*q+:64]);
      end

      for (int p = 0; p < 4; p++) begin
        update_xoff(p);
        if (data_before[p] != data_stored[p] + (reserved[p] == 1) || cmd_before[p] != cmd_stored[p] + (reserved[p] == 2))
          quiet[p] = 0;
        else quiet[p]++;
        check_resend(p);
        check_flow(p);
        if (crc_error_event[p]) seen_crc[p]++;
        if (fifo_overflow_event[p]) seen_overflow[p]++;
        if (hop_kill_event[p]) seen_hop_kill[p]++;
      end

      if (failover_event) seen_failovers++;
      if (upstream_change) begin
        if (expected_change.size() == 0) begin
          `NBK_ERROR($sformatf("upstream_change %0d to %0d not expected", upstream_old, upstream_new
                     ));
        end else begin
          `NBK_CHECK_EQ({upstream_old, upstream_new}, expected_change.pop_front(),
                        "upstream_change old and new");
        end
      end

      if (hold_model != hold_model_last) hold_changed_at = cycle;
      hold_model_last = hold_model;
      if (int'(cycle - hold_changed_at) > 8 && !hold_pending)
        compare_once(0, 3, int'(hold_active), int'(hold_model), "hold_active");

      // Status levels once the route has settled
      if (int'(cycle - route_changed_at) > 8) begin
        `NBK_CHECK_EQ(upstream_valid, up_valid, "upstream_valid");
        if (up_valid) `NBK_CHECK_EQ(int'(upstream_port), up, "upstream_port");
      end
    end
  end

  // Closing checks, after the test has let the traffic drain
  task automatic final_checks(bit allow_left = 0);
    int left;
    left = 0;
    foreach (expected[s, d])
      foreach (expected[s][d][i]) begin
        if (!expected[s][d][i].may_lose) begin
          left++;
          if (left <= 5)
            $display(
                "  still expected from source %0d to %s: %s",
                s,
                d == DEST_UP ? "upstream" : $sformatf(
                    "port %0d", d
                ),
                describe(
                    expected[s][d][i].packet.kind, expected[s][d][i].packet.data
                )
            );
        end
      end
    foreach (executions[p]) foreach (executions[p][i]) if (!executions[p][i].may_lose) left++;
    if (!allow_left) `NBK_CHECK_EQ(left, 0, "packets and commands never delivered");
    foreach (router_built[p])
      `NBK_CHECK_EQ(router_built[p].size(), 0, $sformatf(
                    "router-built packets missing on port %0d", p));
    `NBK_CHECK_EQ(expected_change.size(), 0, "upstream changes without upstream_change");
    `NBK_CHECK_EQ(seen_failovers, expect_failovers, "failover_event pulses");
    for (int p = 0; p < 4; p++) begin
      `NBK_CHECK_EQ(seen_crc[p], expect_crc[p], $sformatf("crc_error_event[%0d] pulses", p));
      `NBK_CHECK_EQ(seen_overflow[p], expect_overflow[p], $sformatf(
                    "fifo_overflow_event[%0d] pulses", p));
      `NBK_CHECK_EQ(seen_hop_kill[p], expect_hop_kill[p], $sformatf("hop_kill_event[%0d] pulses", p
                    ));
    end
    for (int p = 0; p < 4; p++) begin
      `NBK_CHECK(!pending_on[p], $sformatf("loss pending on port %0d never written", p));
      if (losses[p] != 0 || markers_out[p] != 0)
        $display(
            "scoreboard: port %0d lost %0d packets, wrote %0d markers, %0d markers with %0d losses left upstream, %0d discarded by a reset",
            p,
            losses[p],
            markers_written[p],
            markers_out[p],
            marker_losses_out[p],
            markers_discarded[p]
        );
    end
    $display(
        "scoreboard: %0d packets delivered, %0d commands executed, %0d dropped silently, %0d left",
        delivered, executed, dropped, left);
    for (int p = 0; p < 4; p++)
      $display(
          "scoreboard: port %0d sent %0d, %0d CRC errors, %0d hop kills, %0d overflows",
          p,
          departures_on[p],
          expect_crc[p],
          expect_hop_kill[p],
          expect_overflow[p]
      );
  endtask

endmodule
