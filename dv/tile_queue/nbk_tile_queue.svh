// Queue overflow from a far end that ignores XOFF, included in the tile testbench module

localparam int QUEUE_BURST = 40;
localparam int QUEUE_DATA_FIFO = 8;
localparam int QUEUE_REPLY_CYCLES = 20000;

// Rogue packets are hits of their own source ID with the sequence number in the stamp
function automatic logic [63:0] rogue_packet(int number);
  logic [63:0] p = '0;
  p[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO] = ROGUE_ID;
  p[NBK_HIT_CHANNEL_HI:NBK_HIT_CHANNEL_LO] = 6'h2A;
  p[NBK_HIT_STAMP_HI:NBK_HIT_STAMP_LO] = 24'(number);
  p[NBK_HIT_CODE_HI:NBK_HIT_CODE_LO] = 8'(number * 37 + 5);
  return seal_packet(NBK_KIND_HIT, p);
endfunction

function automatic int rogue_sequence(logic [63:0] p);
  return int'(p[NBK_HIT_STAMP_HI:NBK_HIT_STAMP_LO]);
endfunction

function automatic bit from_rogue(rx_packet_t p);
  return p.crc_ok && p.bits[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO] == ROGUE_ID;
endfunction

// Random hits on one chip, each channel's hits far enough apart to be taken
task automatic queue_hits(int k, int count, longint first, int span);
  /*verilator no_inline_task*/
  longint next_free [NCH];
  foreach (next_free[c]) next_free[c] = first;
  for (int i = 0; i < count; i++) begin
    automatic int c = $urandom_range(0, NCH - 1);
    automatic longint when = first + longint'($urandom_range(0, span));
    if (when < next_free[c]) when = next_free[c];
    next_free[c] = when + 200;
    disc_pulse(k, c, when, random_offset());
  end
endtask

task automatic enable_rogue();
  /*verilator no_inline_task*/
  line_cycles[ROGUE_LINE] = $urandom_range(0, 12);
  line_phase[ROGUE_LINE] = random_phase();
  rogue_rx.delete();
  rogue_listen = 1;
  u_rogue.ignore_xoff = 1;
  rogue_enable = 1;
  while (!rogue_drive) @(posedge clk);
endtask

task automatic test_queue_overflow();
  /*verilator no_inline_task*/
  longint first;
  longint released;
  int monitor_from;
  int left_before_release = 0;
  int past_xoff_before;
  int arrived = 0;
  int last_sequence = -1;
  int reports = 0;
  int reported = 0;
  int dropped;
  bit reply_seen = 0;
  logic [31:0] value;
  logic [7:0] level_addr = port_reg(ROGUE_PORT, NBK_PREG_FIFO_LEVEL);

  bring_up();
  check(MON_SOURCE == ROGUE_CHIP && parent[ROGUE_CHIP] == MON_CHIP,
        $sformatf("queue: the line monitor watches chip %0d, the rogue sits on chip %0d",
                  MON_SOURCE, ROGUE_CHIP));
  model.start_window();
  sync_tile();

  // The rogue chip's own hits are out before the block, so only the rogue's
  // packets compete for its upstream port while the queue fills
  first = now_edge() + 200;
  for (int k = 0; k < CHIPS; k++)
    if (k == ROGUE_CHIP) queue_hits(k, 6, first, 3000);
    else queue_hits(k, 12, first, 30000);

  enable_rogue();
  wait_cycles(1500);
  check(u_rogue.rx_locked, "queue: the rogue did not lock on the chip's port");
  expect_reg(ROGUE_CHIP, NBK_REG_STATUS, 32'b1 << ROGUE_PORT, 32'b1 << ROGUE_PORT);
  while (now_edge() < first + 6000) @(posedge clk);

  // Controller holds XOFF, so nothing drains upstream of the rogue chip
  u_ctl.set_xoff(1);
  wait_cycles(1200);
  monitor_from = u_mon.rx_q.size();
  past_xoff_before = u_rogue.packets_past_xoff;
  for (int s = 0; s < QUEUE_BURST; s++) u_rogue.send_packet(NBK_KIND_HIT, rogue_packet(s));
  u_rogue.wait_tx_empty();
  wait_cycles(1000);

  // FIFO_LEVEL is read while the queue is full, and its reply waits for the
  // release. The loop below takes every reply that comes in the meantime.
  reject_stray_replies("queue, before the blocked read");
  u_ctl.send_packet(NBK_KIND_CTRL, make_command(model.chip_id[ROGUE_CHIP], 0, level_addr, 32'h0));
  commands_sent++;
  wait_cycles(5000);
  for (int i = monitor_from; i < u_mon.rx_q.size(); i++)
    if (from_rogue(u_mon.rx_q[i])) left_before_release++;
  released = now_edge();
  u_ctl.set_xoff(0);

  while (!reply_seen && now_edge() - released < QUEUE_REPLY_CYCLES) begin
    @(posedge clk);
    while (replies.size() > 0) begin
      automatic rx_packet_t p = replies.pop_front();
      if (p.bits[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO] == model.chip_id[ROGUE_CHIP] &&
          p.bits[NBK_REPLY_ADDR_HI:NBK_REPLY_ADDR_LO] == level_addr) begin
        reply_seen = 1;
        value = p.bits[NBK_REPLY_DATA_HI:NBK_REPLY_DATA_LO];
        check(!p.bits[NBK_REPLY_ERROR] && value[3:0] == 4'(QUEUE_DATA_FIFO) && value[6:4] == 0,
              $sformatf("queue: FIFO_LEVEL of chip %0d port %0d read %08h while blocked, expected %0d data packets",
                        ROGUE_CHIP, ROGUE_PORT, value, QUEUE_DATA_FIFO));
      end else begin
        fail($sformatf("queue: unexpected reply %s", packet_str(p.kind, p.bits)));
      end
    end
  end
  check(reply_seen, "queue: no reply to the FIFO_LEVEL read sent while blocked");

  // The last report may wait for the report gap after the previous one
  wait_cycles(NBK_ERR_HOLDOFF_CYCLES + 2000);
  drain();
  $display("queue: rogue sent %0d packets, %0d after the chip's XOFF; %0d left the rogue chip before the release, %0d reached the controller",
           QUEUE_BURST, u_rogue.packets_past_xoff - past_xoff_before, left_before_release,
           rogue_rx.size());
  check(u_rogue.packets_past_xoff - past_xoff_before > 0,
        "queue: the rogue never started a packet against the chip's XOFF");

  // Rogue packets arrive once each, in order, unchanged but for hop count and CRC
  foreach (rogue_rx[i]) begin
    automatic rx_packet_t p = rogue_rx[i];
    automatic int s = rogue_sequence(p.bits);
    automatic logic [63:0] sent = rogue_packet(s);
    check(p.kind == NBK_KIND_HIT && s < QUEUE_BURST && p.bits[58:8] == sent[58:8] &&
          p.bits[NBK_PKT_HOP_HI:NBK_PKT_HOP_LO] == 5'(depth[ROGUE_CHIP] + 1),
          $sformatf("queue: rogue packet changed on the way: %s", packet_str(p.kind, p.bits)));
    check(s > last_sequence,
          $sformatf("queue: rogue packet %0d after packet %0d", s, last_sequence));
    last_sequence = s;
    arrived++;
  end

  // Blocked upstream, the queue fills to eight and every later packet is
  // dropped, so the survivors are those that left before the block and eight
  dropped = QUEUE_BURST - arrived;
  check(dropped > 0, "queue: no rogue packet was dropped");
  check(arrived == left_before_release + QUEUE_DATA_FIFO &&
        last_sequence == left_before_release + QUEUE_DATA_FIFO - 1,
        $sformatf("queue: %0d rogue packets arrived, up to number %0d, expected numbers 0 to %0d (%0d left before the release, %0d in the queue)",
                  arrived, last_sequence, left_before_release + QUEUE_DATA_FIFO - 1,
                  left_before_release, QUEUE_DATA_FIFO));

  // Counters: the overflow on the rogue port only, nothing cut or bad
  expect_reg(ROGUE_CHIP, port_reg(ROGUE_PORT, NBK_PREG_FIFO_OVERFLOW), 32'(dropped));
  expect_reg(ROGUE_CHIP, port_reg(ROGUE_PORT, NBK_PREG_CRC_ERR), 32'h0);
  expect_reg(ROGUE_CHIP, port_reg(ROGUE_PORT, NBK_PREG_ABORT), 32'h0);
  expect_reg(ROGUE_CHIP, port_reg(ROGUE_PORT, NBK_PREG_CODE_ERR), 32'h0);
  for (int k = 0; k < CHIPS; k++)
    for (int p = 0; p < 4; p++)
      if (connected_ports(k)[p]) expect_reg(k, port_reg(p, NBK_PREG_FIFO_OVERFLOW), 32'h0);

  // Every other source's stream is whole, and the reports add up to the drops
  void'(compare_all("queue"));
  model.count_error(ROGUE_CHIP, NBK_ERR_FIFO_OVERFLOW, ROGUE_PORT, dropped);
  for (int k = 0; k < CHIPS; k++) model.check_error_reports(k, "queue");
  foreach (model.seen_errors[ROGUE_CHIP][i]) begin
    automatic logic [63:0] p = model.seen_errors[ROGUE_CHIP][i].bits;
    if (p[NBK_ERR_CLASS_HI:NBK_ERR_CLASS_LO] != NBK_ERR_FIFO_OVERFLOW) continue;
    reports++;
    reported += int'(p[NBK_ERR_COUNT_HI:NBK_ERR_COUNT_LO]);
    check(p[NBK_PKT_HOP_HI:NBK_PKT_HOP_LO] == 5'(depth[ROGUE_CHIP]) &&
          p[NBK_ERR_SOURCE_HI:NBK_ERR_SOURCE_LO] == 6'(ROGUE_PORT) &&
          p[NBK_ERR_COUNT_HI:NBK_ERR_COUNT_LO] != 0 && p[NBK_ERR_COUNT_LO-1:8] == '0,
          $sformatf("queue: FIFO_OVERFLOW report %s", packet_str(NBK_KIND_CTRL, p)));
  end
  $display("queue: %0d dropped, %0d FIFO_OVERFLOW reports counting %0d", dropped, reports,
           reported);
  check(reports > 0, "queue: no FIFO_OVERFLOW report from the rogue chip");
endtask

task automatic run_queue_test(string name);
  /*verilator no_inline_task*/
  case (name)
    "tile_queue_overflow": test_queue_overflow();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
