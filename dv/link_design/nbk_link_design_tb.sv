// Link designer tests: transmitter, a line with a set delay, receiver, and
// start-of-packet codes rewritten on the line
module nbk_link_design_tb;

  `include "nbk_tb.svh"
  `include "nbk_defs.vh"

  localparam int MAX_DELAY = 12;
  localparam int FRACTIONS = 3;
  localparam int CLOCK_HALF = 8000;
  localparam int FRACTION_DELAYS[FRACTIONS] = '{0, 5000, 11500};
  localparam int LOCK_WAIT_CYCLES = 2000;
  localparam int TRAFFIC_CYCLES = 5000;
  localparam int STEP_CYCLES = 4000;
  localparam int SETTLE_CYCLES = 400;
  localparam int DRAIN_CYCLES = 3000;
  localparam int XOFF_CYCLES = 3000;
  localparam int FLOW_REACTION_CYCLES = 600;
  localparam int PRBS_CYCLES = 4000;
  localparam int REQUEST_ODDS = 1500;
  localparam int FLOW_GAP_LIMIT = NBK_FC_REFRESH_CHARS + 4 * 5;
  localparam int KINDS = 5;
  localparam int KIND_SYNC = int'(NBK_KGROUP_SYNC);
  localparam int KIND_TRIG = int'(NBK_KGROUP_TRIG);
  localparam int KIND_REPLY = int'(NBK_KGROUP_PROBE_REPLY);
  localparam int KIND_PROBE = int'(NBK_KGROUP_PROBE);
  localparam int KIND_PROBE_ALL = int'(NBK_KGROUP_PROBE_ALL);

  // K-character codes from the IEEE 802.3 clause 36 tables, RD- then RD+
  localparam logic [9:0] CODE_SYNC[2] = '{10'b001111_0100, 10'b110000_1011};
  localparam logic [9:0] CODE_SOP_HIT[2] = '{10'b001111_1001, 10'b110000_0110};
  localparam logic [9:0] CODE_TRIG[2] = '{10'b001111_0101, 10'b110000_1010};
  localparam logic [9:0] CODE_REPLY[2] = '{10'b001111_0011, 10'b110000_1100};
  localparam logic [9:0] CODE_XON[2] = '{10'b001111_0010, 10'b110000_1101};
  localparam logic [9:0] CODE_IDLE[2] = '{10'b001111_1010, 10'b110000_0101};
  localparam logic [9:0] CODE_SOP_TAG[2] = '{10'b001111_0110, 10'b110000_1001};
  localparam logic [9:0] CODE_XOFF[2] = '{10'b111010_1000, 10'b000101_0111};
  localparam logic [9:0] CODE_SOP_CTRL[2] = '{10'b110110_1000, 10'b001001_0111};
  localparam logic [9:0] CODE_PROBE[2] = '{10'b101110_1000, 10'b010001_0111};
  localparam logic [9:0] CODE_PROBE_ALL[2] = '{10'b011110_1000, 10'b100001_0111};

  typedef struct {
    logic [15:0] age;
    logic [15:0] arrival;
    logic [6:0]  id;
    logic [15:0] taken;
  } request_t;

  typedef struct {
    logic [63:0] data;
    logic [1:0]  kind;
  } packet_t;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic tx_soft_rst = 1'b0;
  always #(CLOCK_HALF) clk = ~clk;

  nbk_tb_watchdog #(.DEFAULT_CYCLES(1500000)) u_watchdog (.clk(clk));

  // Residence counter, started close to its wrap. In the reset test it is
  // held at 0 during rst, as the chip reset does.
  logic   [15:0] res_time = 16'hF000;
  longint        cycle = 0;
  bit            res_cleared_by_reset = 1'b0;
  always @(posedge clk) begin
    res_time <= (rst && res_cleared_by_reset) ? 16'd0 : res_time + 16'd1;
    cycle    <= cycle + 1;
  end

  // Stimulus
  logic     [        1:0] tx_mode = NBK_PORT_MODE_NORMAL;
  logic     [        1:0] rx_mode = NBK_PORT_MODE_NORMAL;
  logic                   s_pkt_valid = 1'b0;
  logic     [       63:0] s_pkt_data = '0;
  logic     [        1:0] s_pkt_kind = '0;
  logic                   local_xoff = 1'b0;
  logic                   req_valid                      [KINDS];
  request_t               req_data                       [KINDS];
  bit                     traffic_on = 1'b0;
  bit                     requests_on = 1'b0;

  wire                    s_pkt_ready;
  wire                    req_ready                      [KINDS];
  wire                    link_tx;
  wire                    probe_commit_valid;
  wire      [       15:0] probe_commit_time;
  wire                    pkt_sent_event;
  wire                    kchar_sent_event;
  wire                    xoff_wait;

  // Line: whole cycles through flops, then the fraction as a transport delay
  int                     delay_cycles = 0;
  int                     delay_fraction = 0;
  logic     [MAX_DELAY:1] line_taps = '0;
  logic                   line_late = 1'b0;
  always @(posedge clk) line_taps <= {line_taps[MAX_DELAY-1:1], link_tx};
  wire line_whole = (delay_cycles == 0) ? link_tx : line_taps[delay_cycles];
  // The fraction is never 0 when line_late is used
  // verilator lint_off ZERODLY
  always @(line_whole) line_late <= #(delay_fraction) line_whole;
  // verilator lint_on ZERODLY
  wire       line_out = (delay_fraction == 0) ? line_whole : line_late;

  // Optional far end in loopback between the line and the receiver
  bit        through_loop = 1'b0;
  wire       loop_link_tx;
  wire       loop_valid;
  wire [8:0] loop_char;
  bit        sop_test = 1'b0;
  logic      rewrite_out = 1'b0;
  wire       link_rx = sop_test ? rewrite_out : (through_loop ? loop_link_tx : line_out);

  nbk_link_rx u_loop_rx (
      .clk              (clk),
      .rst              (rst),
      .link_rx          (line_out),
      .res_time         (res_time),
      .port_mode        (NBK_PORT_MODE_LOOPBACK),
      .lock_errors      (NBK_RST_LOCK_CFG[7:0]),
      .lock_window      (NBK_RST_LOCK_CFG[23:8]),
      .lock_commas      (NBK_RST_LOCK_CFG[31:24]),
      .m_sop_valid      (),
      .m_sop_kind       (),
      .m_pkt_valid      (),
      .m_pkt_data       (),
      .m_pkt_kind       (),
      .m_pkt_crc_ok     (),
      .m_pkt_abort      (),
      .m_sop_lost       (),
      .m_kg_valid       (),
      .m_kg_type        (),
      .m_kg_value       (),
      .m_kg_id          (),
      .m_kg_arrival     (),
      .m_kg_drift       (),
      .far_xoff         (),
      .m_loop_valid     (loop_valid),
      .m_loop_char      (loop_char),
      .locked           (),
      .drift            (),
      .code_error_event (),
      .disp_error_event (),
      .field_error_event(),
      .prbs_error_event (),
      .lock_lost_event  (),
      .abort_event      ()
  );

  nbk_link_tx u_loop_tx (
      .clk               (clk),
      .rst               (rst),
      .link_tx           (loop_link_tx),
      .res_time          (res_time),
      .port_mode         (NBK_PORT_MODE_LOOPBACK),
      .s_pkt_valid       (1'b0),
      .s_pkt_ready       (),
      .s_pkt_data        (64'd0),
      .s_pkt_kind        (2'd0),
      .s_pkt_pending     (1'b0),
      .far_xoff          (1'b0),
      .local_xoff        (1'b0),
      .local_resend      (1'b0),
      .s_sync_valid      (1'b0),
      .s_sync_ready      (),
      .s_sync_age        (16'd0),
      .s_sync_arrival    (16'd0),
      .s_sync_id         (7'd0),
      .s_trig_valid      (1'b0),
      .s_trig_ready      (),
      .s_trig_age        (16'd0),
      .s_trig_arrival    (16'd0),
      .s_trig_id         (7'd0),
      .s_reply_valid     (1'b0),
      .s_reply_ready     (),
      .s_reply_arrival   (16'd0),
      .s_reply_drift     (7'd0),
      .s_probe_valid     (1'b0),
      .s_probe_ready     (),
      .s_probe_all_valid (1'b0),
      .s_probe_all_ready (),
      .probe_commit_valid(),
      .probe_commit_time (),
      .s_loop_valid      (loop_valid),
      .s_loop_char       (loop_char),
      .pkt_sent_event    (),
      .kchar_sent_event  (),
      .xoff_wait         ()
  );

  wire        m_sop_valid;
  wire [ 1:0] m_sop_kind;
  wire        m_pkt_valid;
  wire [63:0] m_pkt_data;
  wire [ 1:0] m_pkt_kind;
  wire        m_pkt_crc_ok;
  wire        m_pkt_abort;
  wire        m_sop_lost;
  wire        m_kg_valid;
  wire [ 2:0] m_kg_type;
  wire [15:0] m_kg_value;
  wire [ 6:0] m_kg_id;
  wire [15:0] m_kg_arrival;
  wire [ 7:0] m_kg_drift;
  wire        far_xoff;
  wire        m_loop_valid;
  wire [ 8:0] m_loop_char;
  wire        locked;
  wire [ 7:0] drift;
  wire        code_error_event;
  wire        disp_error_event;
  wire        field_error_event;
  wire        prbs_error_event;
  wire        lock_lost_event;
  wire        abort_event;

  nbk_link_tx u_tx (
      .clk               (clk),
      .rst               (rst || tx_soft_rst),
      .link_tx           (link_tx),
      .res_time          (res_time),
      .port_mode         (tx_mode),
      .s_pkt_valid       (s_pkt_valid),
      .s_pkt_ready       (s_pkt_ready),
      .s_pkt_data        (s_pkt_data),
      .s_pkt_kind        (s_pkt_kind),
      .s_pkt_pending     (s_pkt_valid),
      .far_xoff          (far_xoff),
      .local_xoff        (local_xoff),
      .local_resend      (1'b0),
      .s_sync_valid      (req_valid[KIND_SYNC]),
      .s_sync_ready      (req_ready[KIND_SYNC]),
      .s_sync_age        (req_data[KIND_SYNC].age),
      .s_sync_arrival    (req_data[KIND_SYNC].arrival),
      .s_sync_id         (req_data[KIND_SYNC].id),
      .s_trig_valid      (req_valid[KIND_TRIG]),
      .s_trig_ready      (req_ready[KIND_TRIG]),
      .s_trig_age        (req_data[KIND_TRIG].age),
      .s_trig_arrival    (req_data[KIND_TRIG].arrival),
      .s_trig_id         (req_data[KIND_TRIG].id),
      .s_reply_valid     (req_valid[KIND_REPLY]),
      .s_reply_ready     (req_ready[KIND_REPLY]),
      .s_reply_arrival   (req_data[KIND_REPLY].arrival),
      .s_reply_drift     (req_data[KIND_REPLY].id),
      .s_probe_valid     (req_valid[KIND_PROBE]),
      .s_probe_ready     (req_ready[KIND_PROBE]),
      .s_probe_all_valid (req_valid[KIND_PROBE_ALL]),
      .s_probe_all_ready (req_ready[KIND_PROBE_ALL]),
      .probe_commit_valid(probe_commit_valid),
      .probe_commit_time (probe_commit_time),
      .s_loop_valid      (1'b0),
      .s_loop_char       (9'h000),
      .pkt_sent_event    (pkt_sent_event),
      .kchar_sent_event  (kchar_sent_event),
      .xoff_wait         (xoff_wait)
  );

  nbk_link_rx u_rx (
      .clk              (clk),
      .rst              (rst),
      .link_rx          (link_rx),
      .res_time         (res_time),
      .port_mode        (rx_mode),
      .lock_errors      (NBK_RST_LOCK_CFG[7:0]),
      .lock_window      (NBK_RST_LOCK_CFG[23:8]),
      .lock_commas      (NBK_RST_LOCK_CFG[31:24]),
      .m_sop_valid      (m_sop_valid),
      .m_sop_kind       (m_sop_kind),
      .m_pkt_valid      (m_pkt_valid),
      .m_pkt_data       (m_pkt_data),
      .m_pkt_kind       (m_pkt_kind),
      .m_pkt_crc_ok     (m_pkt_crc_ok),
      .m_pkt_abort      (m_pkt_abort),
      .m_sop_lost       (m_sop_lost),
      .m_kg_valid       (m_kg_valid),
      .m_kg_type        (m_kg_type),
      .m_kg_value       (m_kg_value),
      .m_kg_id          (m_kg_id),
      .m_kg_arrival     (m_kg_arrival),
      .m_kg_drift       (m_kg_drift),
      .far_xoff         (far_xoff),
      .m_loop_valid     (m_loop_valid),
      .m_loop_char      (m_loop_char),
      .locked           (locked),
      .drift            (drift),
      .code_error_event (code_error_event),
      .disp_error_event (disp_error_event),
      .field_error_event(field_error_event),
      .prbs_error_event (prbs_error_event),
      .lock_lost_event  (lock_lost_event),
      .abort_event      (abort_event)
  );

  // CRC-8 by long division, independent of the design's CRC
  function automatic logic [7:0] crc8_bits(input logic [65:0] data, input int width);
    logic [7:0] crc = NBK_CRC_INIT;
    for (int i = width - 1; i >= 0; i--) begin
      logic feedback = crc[7] ^ data[i];
      crc = {crc[6:0], 1'b0} ^ (feedback ? NBK_CRC_POLY : 8'h00);
    end
    return crc;
  endfunction

  function automatic packet_t random_packet();
    packet_t packet;
    packet.kind      = 2'($urandom_range(2));
    packet.data      = {$urandom(), $urandom()};
    packet.data[7:0] = crc8_bits({packet.kind, packet.data[63:8], 8'h00} >> 8, 58);
    return packet;
  endfunction

  function automatic logic [15:0] expected_value(int kind, request_t request, logic [15:0] commit);
    logic [16:0] sum;
    if (kind == KIND_REPLY) return commit - request.arrival;
    if (kind == KIND_PROBE || kind == KIND_PROBE_ALL) return 16'h0000;
    sum = {1'b0, request.age} + {1'b0, 16'(commit - request.arrival)};
    return sum[16] ? NBK_AGE_MAX : sum[15:0];
  endfunction

  // Bookkeeping
  packet_t         sent_packets          [    $];
  request_t        taken_requests        [KINDS] [$];
  logic     [15:0] commits               [KINDS] [$];
  longint          commit_cycles         [KINDS] [$];
  logic     [15:0] probe_commits         [    $];
  int              initial_delay;
  longint          step_cycle = -1;
  bit              expect_no_idle = 1'b0;
  bit              far_xoff_history      [ 1024];
  int              chars_since_flow = 0;
  int              prbs_data_chars = 0;
  int              prbs_run = 0;
  bit              prbs_phase = 1'b0;
  int              kgroups_checked = 0;
  int              packets_checked = 0;
  bit              reset_test = 1'b0;
  longint          sent_cycles           [    $];

  // Packets and requests change on the falling edge
  bit              packet_taken = 1'b0;
  bit              request_taken         [KINDS];
  always @(posedge clk) begin
    packet_taken <= s_pkt_valid && s_pkt_ready && !rst;
    if (s_pkt_valid && s_pkt_ready && !rst) begin
      sent_packets.push_back('{s_pkt_data, s_pkt_kind});
      if (reset_test) sent_cycles.push_back(cycle);
    end
    for (int kind = 0; kind < KINDS; kind++) begin
      request_taken[kind] <= req_valid[kind] && req_ready[kind] && !rst;
      if (req_valid[kind] && req_ready[kind] && !rst) begin
        automatic request_t request = req_data[kind];
        request.taken = res_time;
        taken_requests[kind].push_back(request);
      end
    end
  end

  always @(negedge clk) begin
    if (packet_taken || rst) s_pkt_valid = 1'b0;
    if (traffic_on && !s_pkt_valid) begin
      automatic packet_t packet = random_packet();
      s_pkt_valid = 1'b1;
      s_pkt_data  = packet.data;
      s_pkt_kind  = packet.kind;
    end

    for (int kind = 0; kind < KINDS; kind++) begin
      if (request_taken[kind] || rst) req_valid[kind] = 1'b0;
      if (requests_on && !req_valid[kind] && $urandom_range(REQUEST_ODDS - 1) == 0) begin
        req_valid[kind] = 1'b1;
        req_data[kind].age = ($urandom_range(3) == 0) ? 16'hFFFF - 16'($urandom_range(300)) :
            16'($urandom_range(2000));
        req_data[kind].arrival = res_time - 16'($urandom_range(400));
        req_data[kind].id = 7'($urandom());
        req_data[kind].taken = '0;
      end
    end

    far_xoff_history[res_time[9:0]] = far_xoff;
  end

  // Line rewriting for the lost start-of-packet test. The receiver sees
  // link_tx REWRITE_DELAY cycles late, so a character found by the line
  // monitor can still be replaced before it arrives. A bit of link_tx holds
  // for the four monitor samples from the one that took it.
  localparam int REWRITE_DELAY = 480;
  localparam int CYCLES_PER_BIT = NBK_CLOCKS_PER_CHAR / NBK_BITS_PER_CHAR;
  localparam int REWRITE_BACK_CYCLES = (NBK_BITS_PER_CHAR - 1) * CYCLES_PER_BIT;
  localparam int REWRITE_NONE = 0;
  localparam int REWRITE_DATA = 1;
  localparam int REWRITE_CODE_ERROR = 2;
  localparam int REWRITE_K = 3;
  localparam int REWRITE_CUT = 4;
  localparam int CUT_CHAR = 4;
  localparam logic [9:0] CODE_D21_5 = 10'b101010_1010;
  // Valid 6b group with the 4b group 1111, which no character uses and no
  // comma can be found across
  localparam logic [9:0] CODE_INVALID = 10'b101010_1111;

  typedef struct {
    longint     at;
    logic       value;
  } line_bit_t;

  line_bit_t  rewrite_line   [$];
  int         rewrite_request = REWRITE_NONE;
  longint     rewrite_start = -1;
  logic [9:0] rewrite_code = '0;

  task automatic arm_rewrite(logic [9:0] code);
    int disparity = (code == CODE_SOP_CTRL[1] || code == CODE_SOP_HIT[1] ||
                     code == CODE_SOP_TAG[1]) ? 1 : 0;
    rewrite_start = cycle - longint'(REWRITE_BACK_CYCLES);
    case (rewrite_request)
      REWRITE_DATA: rewrite_code = CODE_D21_5;
      REWRITE_CODE_ERROR: rewrite_code = CODE_INVALID;
      REWRITE_K: rewrite_code = CODE_IDLE[disparity];
      default: begin
        rewrite_code  = CODE_INVALID;
        rewrite_start = rewrite_start + longint'(CUT_CHAR * NBK_CLOCKS_PER_CHAR);
      end
    endcase
    if ($test$plusargs("debug"))
      $display("%0d rewrite %0d from cycle %0d with %b", cycle, rewrite_request, rewrite_start,
               rewrite_code);
    rewrite_request = REWRITE_NONE;
  endtask

  always @(negedge clk) begin
    if (sop_test) begin
      rewrite_line.push_back('{cycle, link_tx});
      if (rewrite_start >= 0) begin
        foreach (rewrite_line[i]) begin
          automatic longint offset = rewrite_line[i].at - rewrite_start;
          if (offset >= 0 && offset < longint'(NBK_CLOCKS_PER_CHAR)) begin
            rewrite_line[i].value =
                rewrite_code[NBK_BITS_PER_CHAR-1-int'(offset/longint'(CYCLES_PER_BIT))];
          end
        end
      end
      if (rewrite_line.size() > REWRITE_DELAY) rewrite_out = rewrite_line.pop_front().value;
    end
  end

  int sop_lost_seen = 0;
  int aborts_seen = 0;
  int packets_seen = 0;
  always @(posedge clk) begin
    if (sop_test && !rst) begin
      sop_lost_seen += int'(m_sop_lost);
      aborts_seen += int'(m_pkt_abort);
      packets_seen += int'(m_pkt_valid);
      if (m_pkt_valid) `NBK_CHECK_EQ(m_pkt_crc_ok, 1'b1, "CRC of a packet around a rewrite");
      `NBK_CHECK(!lock_lost_event, "lock lost in the rewrite test");
    end
  end

  // Every start-of-packet rewritten into a data character, a code error or
  // IDLE costs its packet and gives exactly one lost start-of-packet. A
  // packet cut by a code error gives an abort and no lost start-of-packet.
  task automatic run_sop_lost_test();
    int kinds[8] = '{REWRITE_DATA, REWRITE_CODE_ERROR, REWRITE_K, REWRITE_CUT, REWRITE_K,
                     REWRITE_CODE_ERROR, REWRITE_DATA, REWRITE_CUT};
    int lost_before;
    int aborts_before;
    int packets_lost = 0;
    int waited;
    sop_test       = 1'b1;
    rst            = 1'b1;
    delay_cycles   = 0;
    delay_fraction = 0;
    initial_delay  = 0;
    wait_cycles(10);
    rst    = 1'b0;
    waited = 0;
    while (!locked && waited < LOCK_WAIT_CYCLES + REWRITE_DELAY) begin
      wait_cycles(1);
      waited++;
    end
    `NBK_CHECK(locked, "no lock before the rewrite test");
    traffic_on = 1'b1;
    wait_cycles(2000);
    `NBK_CHECK_EQ(sop_lost_seen, 0, "no lost start-of-packet on a clean line");
    `NBK_CHECK_EQ(aborts_seen, 0, "no abort on a clean line");

    foreach (kinds[index]) begin
      lost_before     = sop_lost_seen;
      aborts_before   = aborts_seen;
      rewrite_request = kinds[index];
      waited          = 0;
      while (rewrite_request != REWRITE_NONE && waited < 2000) begin
        wait_cycles(1);
        waited++;
      end
      `NBK_CHECK_EQ(rewrite_request, REWRITE_NONE, "no start-of-packet found to rewrite");
      wait_cycles(REWRITE_DELAY + 4 * NBK_CHARS_PER_PACKET * NBK_CLOCKS_PER_CHAR);
      packets_lost++;
      if (kinds[index] == REWRITE_CUT) begin
        `NBK_CHECK_EQ(sop_lost_seen - lost_before, 0, "lost start-of-packet after a cut");
        `NBK_CHECK_EQ(aborts_seen - aborts_before, 1, "abort of a cut packet");
      end else begin
        `NBK_CHECK_EQ(sop_lost_seen - lost_before, 1, $sformatf(
                      "lost start-of-packet count for rewrite %0d", kinds[index]));
        `NBK_CHECK_EQ(aborts_seen - aborts_before, 0, $sformatf(
                      "abort for rewrite %0d", kinds[index]));
      end
    end

    traffic_on = 1'b0;
    wait_cycles(REWRITE_DELAY + DRAIN_CYCLES);
    `NBK_CHECK_EQ(packets_seen + packets_lost, sent_packets.size(),
                  "packets received and lost against packets sent");
    `NBK_CHECK(packets_seen > 40, "too few packets in the rewrite test");
    `NBK_CHECK(locked, "lock kept through the rewrites");
    $display("rewrite test: %0d packets sent, %0d received, %0d lost start-of-packet pulses",
             sent_packets.size(), packets_seen, sop_lost_seen);
  endtask

  // Line monitor: decodes the grid and the K-characters of link_tx on its own
  int          monitor_phase = -1;
  logic        monitor_previous = 1'b0;
  logic [ 9:0] monitor_window = '0;
  logic [15:0] monitor_times           [10];
  bit          monitor_aligned = 1'b0;
  int          monitor_count = 0;

  function automatic bit code_is(logic [9:0] code, logic [9:0] table_codes[2]);
    return code == table_codes[0] || code == table_codes[1];
  endfunction

  task automatic monitor_char(logic [9:0] code, logic [15:0] commit);
    longint commit_cycle = cycle - longint'(16'(res_time - commit));
    int     kind = -1;
    if (code_is(code, CODE_SYNC)) kind = KIND_SYNC;
    else if (code_is(code, CODE_TRIG)) kind = KIND_TRIG;
    else if (code_is(code, CODE_REPLY)) kind = KIND_REPLY;
    else if (code_is(code, CODE_PROBE)) kind = KIND_PROBE;
    else if (code_is(code, CODE_PROBE_ALL)) kind = KIND_PROBE_ALL;
    if ($test$plusargs("debug"))
      $display("%0d char %b commit %h kind %0d", cycle, code, commit, kind);
    if (kind >= 0) begin
      commits[kind].push_back(commit);
      commit_cycles[kind].push_back(commit_cycle);
    end

    if (code_is(code, CODE_XON) || code_is(code, CODE_XOFF)) begin
      chars_since_flow = 0;
    end else if (!prbs_phase) begin
      chars_since_flow++;
      `NBK_CHECK(chars_since_flow <= FLOW_GAP_LIMIT, $sformatf(
                 "no flow-control refresh in %0d characters", chars_since_flow));
    end

    if (code_is(code, CODE_IDLE)) begin
      `NBK_CHECK(!expect_no_idle, "idle sent while a packet was waiting");
      if (prbs_phase) begin
        `NBK_CHECK(prbs_run == 0 || prbs_run == 15, $sformatf(
                   "%0d PRBS characters between idles", prbs_run));
        prbs_run = 0;
      end
    end else if (prbs_phase && kind < 0) begin
      prbs_run++;
      prbs_data_chars++;
    end

    if (code_is(
            code, CODE_SOP_CTRL
        ) || code_is(
            code, CODE_SOP_HIT
        ) || code_is(
            code, CODE_SOP_TAG
        )) begin
      `NBK_CHECK(!far_xoff_history[10'(commit-16'd1)], "packet started while the far end was XOFF");
      if (sop_test && rewrite_request != REWRITE_NONE) arm_rewrite(code);
    end
  endtask

  bit rst_held = 1'b0;
  always @(posedge clk) rst_held <= rst || tx_soft_rst;

  always @(negedge clk) begin
    if (rst_held) begin
      monitor_phase    = -1;
      monitor_aligned  = 1'b0;
      monitor_previous = 1'b0;
      `NBK_CHECK(link_tx === 1'b0, "link_tx not 0 during reset");
    end else begin
      if (link_tx !== monitor_previous) begin
        if (monitor_phase < 0) monitor_phase = int'(cycle % 4);
        else `NBK_CHECK(int'(cycle % 4) == monitor_phase, "link_tx moved off its 4-cycle grid");
      end
      monitor_previous = link_tx;
      if (monitor_phase >= 0 && int'(cycle % 4) == monitor_phase) begin
        monitor_window = {monitor_window[8:0], link_tx};
        for (int i = 9; i > 0; i--) monitor_times[i] = monitor_times[i-1];
        monitor_times[0] = res_time;
        if (monitor_window[9:3] == 7'b0011111 || monitor_window[9:3] == 7'b1100000) begin
          monitor_aligned = 1'b1;
          monitor_count   = 0;
          monitor_char(monitor_window, monitor_times[9]);
        end else if (monitor_aligned) begin
          monitor_count++;
          if (monitor_count == 10) begin
            monitor_count = 0;
            monitor_char(monitor_window, monitor_times[9]);
          end
        end
      end
    end
  end

  // Receiver checks
  logic [7:0] drift_seen = '0;
  always @(posedge clk) begin
    if (!rst && !reset_test && !sop_test) begin
      if (probe_commit_valid) begin
        if ($test$plusargs("debug")) $display("%0d probe commit %h", cycle, probe_commit_time);
        probe_commits.push_back(probe_commit_time);
      end
      if ($test$plusargs("debug") && drift != drift_seen)
        $display("%0d drift %0d -> %0d", cycle, $signed(drift_seen), $signed(drift));
      drift_seen <= drift;
      if ($test$plusargs("debug") && m_kg_valid)
        $display("%0d kg %0d arrival %h", cycle, m_kg_type, m_kg_arrival);

      if (m_pkt_valid) begin
        packet_t expected;
        `NBK_CHECK(sent_packets.size() > 0, "packet received that was never sent");
        if (sent_packets.size() > 0) begin
          expected = sent_packets.pop_front();
          `NBK_CHECK_EQ(m_pkt_data, expected.data, "packet data");
          `NBK_CHECK_EQ(m_pkt_kind, expected.kind, "packet kind");
          `NBK_CHECK_EQ(m_pkt_crc_ok, 1'b1, "packet CRC flag");
          packets_checked++;
        end
      end

      if (m_kg_valid) begin
        automatic int kind = int'(m_kg_type);
        `NBK_CHECK(kind < KINDS, "unknown K-group type");
        if (kind < KINDS) begin
          `NBK_CHECK(taken_requests[kind].size() > 0 && commits[kind].size() > 0, $sformatf(
                     "K-group %0d received without request or commit", kind));
          if (taken_requests[kind].size() > 0 && commits[kind].size() > 0) begin
            automatic request_t request = taken_requests[kind].pop_front();
            automatic logic [15:0] commit = commits[kind].pop_front();
            automatic longint commit_cycle = commit_cycles[kind].pop_front();
            automatic
            logic signed [15:0]
            offset = m_kg_arrival - commit - {{8{m_kg_drift[7]}}, m_kg_drift};
            `NBK_CHECK_EQ(commit, request.taken + 16'd1, "commit edge after the request's ready");
            `NBK_CHECK_EQ(m_kg_value, expected_value(kind, request, commit), "K-group value");
            if (kind == KIND_PROBE || kind == KIND_PROBE_ALL) begin
              `NBK_CHECK_EQ(m_kg_id, 7'd0, "K-group id");
            end else begin
              `NBK_CHECK_EQ(m_kg_id, request.id, "K-group id");
            end
            `NBK_CHECK_EQ(offset, 16'(initial_delay + 1), "arrival - commit - drift");
            if (step_cycle < 0 || commit_cycle > step_cycle + longint'(SETTLE_CYCLES)) begin
              `NBK_CHECK_EQ(16'(m_kg_arrival - commit), 16'(delay_cycles + 1), "arrival - commit");
              `NBK_CHECK_EQ(m_kg_drift, 8'(delay_cycles - initial_delay), "drift at arrival");
            end
            if (kind == KIND_PROBE) begin
              `NBK_CHECK(
                  probe_commits.size() > 0, $sformatf(
                  "PROBE without probe_commit_valid, commit %h taken %h", commit, request.taken));
              if (probe_commits.size() > 0) begin
                automatic logic [15:0] probe_commit = probe_commits.pop_front();
                `NBK_CHECK_EQ(probe_commit, commit, "probe_commit_time");
              end
            end
            kgroups_checked++;
          end
        end
      end

      `NBK_CHECK(!m_pkt_abort, "packet aborted");
      `NBK_CHECK(!code_error_event, "code error");
      `NBK_CHECK(!disp_error_event, "disparity error");
      `NBK_CHECK(!field_error_event, "field error");
      `NBK_CHECK(!prbs_error_event, "PRBS error");
      `NBK_CHECK(!lock_lost_event, "lock lost");
    end
  end

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic run_link(int delay, int fraction_index, int step, bit with_xoff, bit with_prbs,
                          bit with_loop);
    int waited;
    rst              = 1'b1;
    traffic_on       = 1'b0;
    requests_on      = 1'b0;
    expect_no_idle   = 1'b0;
    local_xoff       = 1'b0;
    tx_mode          = NBK_PORT_MODE_NORMAL;
    rx_mode          = NBK_PORT_MODE_NORMAL;
    delay_cycles     = delay;
    delay_fraction   = FRACTION_DELAYS[fraction_index];
    initial_delay    = delay;
    through_loop     = with_loop;
    step_cycle       = -1;
    chars_since_flow = 0;
    wait_cycles(10);
    for (int kind = 0; kind < KINDS; kind++) begin
      `NBK_CHECK(taken_requests[kind].size() == 0 && commits[kind].size() == 0, $sformatf(
                 "K-group %0d left over from the previous run", kind));
      taken_requests[kind].delete();
      commits[kind].delete();
      commit_cycles[kind].delete();
    end
    probe_commits.delete();
    rst    = 1'b0;

    waited = 0;
    while (!locked && waited < LOCK_WAIT_CYCLES) begin
      wait_cycles(1);
      waited++;
    end
    `NBK_CHECK(locked, $sformatf("no lock at delay %0d", delay));
    wait_cycles(100);

    // Back-to-back packets with groups cutting in
    traffic_on = 1'b1;
    wait_cycles(800);
    expect_no_idle = 1'b1;
    requests_on    = !with_loop;
    wait_cycles(TRAFFIC_CYCLES);

    if (step != 0) begin
      step_cycle   = cycle;
      delay_cycles = delay + step;
      wait_cycles(SETTLE_CYCLES);
      `NBK_CHECK_EQ(drift, 8'(step), "drift counter after a delay step");
      wait_cycles(STEP_CYCLES);
    end

    if (with_xoff) begin
      expect_no_idle = 1'b0;
      local_xoff     = 1'b1;
      wait_cycles(FLOW_REACTION_CYCLES);
      `NBK_CHECK_EQ(far_xoff, 1'b1, "far_xoff after XOFF");
      wait_cycles(XOFF_CYCLES);
      local_xoff = 1'b0;
      wait_cycles(FLOW_REACTION_CYCLES);
      `NBK_CHECK_EQ(far_xoff, 1'b0, "far_xoff after XON");
    end

    // Drain
    expect_no_idle = 1'b0;
    requests_on    = 1'b0;
    traffic_on     = 1'b0;
    wait_cycles(DRAIN_CYCLES);
    `NBK_CHECK_EQ(sent_packets.size(), 0, "packets sent but not received");
    for (int kind = 0; kind < KINDS; kind++) begin
      `NBK_CHECK_EQ(taken_requests[kind].size(), 0, $sformatf(
                    "K-groups of kind %0d not received", kind));
    end

    if (with_prbs) begin
      prbs_data_chars = 0;
      prbs_run        = 0;
      prbs_phase      = 1'b1;
      tx_mode         = NBK_PORT_MODE_PRBS;
      rx_mode         = NBK_PORT_MODE_PRBS;
      wait_cycles(PRBS_CYCLES);
      `NBK_CHECK(prbs_data_chars > PRBS_CYCLES / 50, "too few PRBS characters");
      `NBK_CHECK(locked, "lock kept in PRBS mode");
      prbs_phase = 1'b0;
    end
    $display("delay %0d + %0d/%0d, step %0d, loopback %0d: %0d packets and %0d K-groups so far",
             delay, FRACTION_DELAYS[fraction_index], 2 * CLOCK_HALF, step, with_loop,
             packets_checked, kgroups_checked);
  endtask

  // Soft link reset test
  //
  // The transmitter's soft reset is started at each residue of the residence
  // counter modulo 4, in idle and inside a packet, while the far receiver
  // runs on. The sampler below watches link_tx on its own.

  localparam int RESIDUES = 4;
  localparam int FIRST_CHAR_BITS = 2 * NBK_BITS_PER_CHAR;
  localparam int RECOVERY_CYCLES = 3 * NBK_CLOCKS_PER_CHAR + MAX_DELAY + 10;
  localparam int RESET_DELAYS = 2;
  localparam int RESET_DELAY[RESET_DELAYS] = '{4, 9};
  localparam int RESET_FRACTION[RESET_DELAYS] = '{0, 2};
  localparam int PACKET_INSIDE_CYCLES = 150;
  localparam int LOCK_WINDOW_CYCLES = int'(NBK_RST_LOCK_CFG[23:8]) * NBK_CLOCKS_PER_CHAR;
  localparam longint RESET_WINDOW = longint'(NBK_LINK_RESET_CYCLES) + longint'(RECOVERY_CYCLES);
  localparam longint MODE_WINDOW = 2 * longint'(PRBS_CYCLES);

  bit     grid_known = 1'b0;
  int     grid_phase = 0;
  longint grid_changes = 0;
  logic   line_previous = 1'b0;
  bit     capture_on = 1'b0;
  logic   captured_bits             [$];
  longint last_reset_start = -1;
  longint errors_allowed_until = -1;
  int     packets_cut = 0;
  int     first_idles_seen = 0;

  // Line sampler: every change outside a reset lands on one grid, where the
  // residence counter has just stepped to 1 modulo 4
  always @(negedge clk) begin
    int phase;
    phase = int'(cycle % longint'(NBK_CLOCKS_PER_BIT));
    if (reset_test && !rst_held) begin
      if (link_tx !== line_previous) begin
        `NBK_CHECK_EQ(res_time[1:0], 2'd1, "residence counter just after a link_tx change");
        if (!grid_known) begin
          grid_known = 1'b1;
          grid_phase = phase;
        end else begin
          `NBK_CHECK(phase == grid_phase, $sformatf(
                     "link_tx changed in cycle %0d, off the grid at phase %0d", cycle, grid_phase));
        end
        grid_changes++;
      end
      if (capture_on && grid_known && phase == grid_phase) begin
        captured_bits.push_back(link_tx);
        if (captured_bits.size() == FIRST_CHAR_BITS) capture_on = 1'b0;
      end
    end
    line_previous = link_tx;
  end

  // Far receiver: stays locked, errors only around a reset, packets intact
  // except the one a reset cut
  always @(posedge clk) begin
    if (reset_test && !rst) begin
      if (m_pkt_valid) begin
        while (sent_packets.size() > 0 && sent_cycles[0] < last_reset_start &&
               sent_packets[0].data !== m_pkt_data) begin
          void'(sent_packets.pop_front());
          void'(sent_cycles.pop_front());
          packets_cut++;
        end
        `NBK_CHECK(sent_packets.size() > 0, "packet received that was never sent");
        if (sent_packets.size() > 0) begin
          automatic packet_t expected = sent_packets.pop_front();
          void'(sent_cycles.pop_front());
          `NBK_CHECK_EQ(m_pkt_data, expected.data, "packet data");
          `NBK_CHECK_EQ(m_pkt_kind, expected.kind, "packet kind");
          `NBK_CHECK_EQ(m_pkt_crc_ok, 1'b1, "packet CRC flag");
          packets_checked++;
        end
      end
      if ($test$plusargs("debug") && (code_error_event || disp_error_event || m_pkt_abort))
        $display(
            "%0d far receiver: code %0d disparity %0d abort %0d",
            cycle,
            code_error_event,
            disp_error_event,
            m_pkt_abort
        );
      `NBK_CHECK(!lock_lost_event, "far receiver lost lock");
      if (errors_allowed_until >= 0 && cycle > errors_allowed_until) begin
        `NBK_CHECK(!m_pkt_abort, "packet aborted away from a reset");
        `NBK_CHECK(!code_error_event, "code error away from a reset");
        `NBK_CHECK(!disp_error_event, "disparity error away from a reset");
        `NBK_CHECK(!field_error_event, "field error away from a reset");
        `NBK_CHECK(!prbs_error_event, "PRBS error");
      end
    end
  end

  // The first character after the release must be IDLE, in either disparity.
  // Bits before it may only continue the reset's low level.
  task automatic check_first_char(int residue, bit in_packet);
    int start = -1;
    for (int offset = 0; offset + NBK_BITS_PER_CHAR <= FIRST_CHAR_BITS && start < 0; offset++) begin
      logic [9:0] code;
      for (int i = 0; i < NBK_BITS_PER_CHAR; i++) code[9-i] = captured_bits[offset+i];
      if (code_is(code, CODE_IDLE)) start = offset;
    end
    `NBK_CHECK(start >= 0 && start < NBK_BITS_PER_CHAR, $sformatf(
               "no IDLE in the first character after a reset at residue %0d, packet %0d",
               residue,
               in_packet));
    for (int i = 0; i < start; i++) begin
      `NBK_CHECK(captured_bits[i] === 1'b0, $sformatf(
                 "bit %0d after the release is not the reset level (residue %0d, packet %0d)",
                 i,
                 residue,
                 in_packet
                 ));
    end
    if (start >= 0) first_idles_seen++;
  endtask

  task automatic soft_reset(int residue, bit in_packet);
    logic [7:0] drift_before = drift;
    int         cut_before = packets_cut;
    if (in_packet) begin
      traffic_on = 1'b1;
      do wait_cycles(1); while (!packet_taken);
      wait_cycles(PACKET_INSIDE_CYCLES);
    end else begin
      traffic_on = 1'b0;
      wait_cycles(DRAIN_CYCLES);
      `NBK_CHECK_EQ(sent_packets.size(), 0, "packets not received before an idle reset");
    end
    while (int'(res_time[1:0]) != residue) wait_cycles(1);

    // res_time is sampled with the reset by the next rising edge
    tx_soft_rst          = 1'b1;
    last_reset_start     = cycle;
    errors_allowed_until = cycle + RESET_WINDOW;
    if ($test$plusargs("debug")) $display("%0d soft reset starts", cycle);
    captured_bits.delete();
    wait_cycles(NBK_LINK_RESET_CYCLES);
    tx_soft_rst      = 1'b0;
    capture_on       = 1'b1;
    chars_since_flow = 0;

    wait_cycles(RECOVERY_CYCLES + 2 * NBK_CLOCKS_PER_CHAR);
    `NBK_CHECK(!capture_on, "first character after the release not captured");
    check_first_char(residue, in_packet);
    `NBK_CHECK(locked, "far receiver unlocked after a soft reset");
    `NBK_CHECK_EQ(drift, drift_before, "far receiver's drift across a soft reset");

    // Traffic after the release reaches the far end intact
    traffic_on = 1'b1;
    wait_cycles(4 * NBK_CHARS_PER_PACKET * NBK_CLOCKS_PER_CHAR);
    traffic_on = 1'b0;
    wait_cycles(DRAIN_CYCLES);
    while (sent_packets.size() > 0 && sent_cycles[0] < last_reset_start) begin
      void'(sent_packets.pop_front());
      void'(sent_cycles.pop_front());
      packets_cut++;
    end
    `NBK_CHECK_EQ(sent_packets.size(), 0, "packets sent after a soft reset but not received");
    `NBK_CHECK_EQ(packets_cut - cut_before, int'(in_packet), "packets cut by a soft reset");

    // Let the far receiver's error window close before the next reset
    wait_cycles(LOCK_WINDOW_CYCLES);
    $display("soft reset at residue %0d, %s: first IDLE seen, %0d packets so far", residue,
             in_packet ? "inside a packet" : "idle", packets_checked);
  endtask

  task automatic run_reset_grid(int delay, int fraction_index);
    int waited;
    reset_test           = 1'b1;
    res_cleared_by_reset = 1'b1;
    rst                  = 1'b1;
    traffic_on           = 1'b0;
    requests_on          = 1'b0;
    expect_no_idle       = 1'b0;
    local_xoff           = 1'b0;
    tx_mode              = NBK_PORT_MODE_NORMAL;
    rx_mode              = NBK_PORT_MODE_NORMAL;
    delay_cycles         = delay;
    delay_fraction       = FRACTION_DELAYS[fraction_index];
    initial_delay        = delay;
    through_loop         = 1'b0;
    grid_known           = 1'b0;
    errors_allowed_until = -1;
    last_reset_start     = -1;
    sent_packets.delete();
    sent_cycles.delete();
    wait_cycles(10 + delay);
    rst    = 1'b0;

    waited = 0;
    while (!locked && waited < LOCK_WAIT_CYCLES) begin
      wait_cycles(1);
      waited++;
    end
    `NBK_CHECK(locked, $sformatf("no lock at delay %0d", delay));
    errors_allowed_until = cycle;
    wait_cycles(100);

    for (int residue = 0; residue < RESIDUES; residue++) begin
      soft_reset(residue, 1'b1);
      soft_reset(residue, 1'b0);
    end

    // A mode change keeps the grid as well; only the sampler checks here
    errors_allowed_until = cycle + MODE_WINDOW;
    prbs_phase           = 1'b1;
    prbs_run             = 0;
    tx_mode              = NBK_PORT_MODE_PRBS;
    rx_mode              = NBK_PORT_MODE_PRBS;
    wait_cycles(PRBS_CYCLES);
    tx_mode          = NBK_PORT_MODE_NORMAL;
    rx_mode          = NBK_PORT_MODE_NORMAL;
    prbs_phase       = 1'b0;
    chars_since_flow = 0;
    wait_cycles(PRBS_CYCLES);
    soft_reset(1, 1'b1);

    $display("delay %0d + %0d/%0d: %0d link_tx changes on the grid", delay,
             FRACTION_DELAYS[fraction_index], 2 * CLOCK_HALF, grid_changes);
  endtask

  task automatic run_smoke();
    for (int delay = 0; delay <= MAX_DELAY; delay++) begin
      for (int fraction = 0; fraction < FRACTIONS; fraction++) begin
        automatic int step = 0;
        if (fraction == 1 && delay < MAX_DELAY) step = 1;
        if (fraction == 2 && delay > 0) step = -1;
        run_link(delay, fraction, step, delay == 5 && fraction == 0, delay == 3 && fraction == 0,
                 1'b0);
      end
    end
    run_link(2, 1, 0, 1'b0, 1'b0, 1'b1);
    run_link(9, 2, 0, 1'b1, 1'b0, 1'b1);
    `NBK_CHECK(packets_checked > 500, "too few packets checked");
    `NBK_CHECK(kgroups_checked > 600, "too few K-groups checked");
  endtask

  task automatic run_reset_test();
    for (int run = 0; run < RESET_DELAYS; run++) begin
      run_reset_grid(RESET_DELAY[run], RESET_FRACTION[run]);
    end
    `NBK_CHECK_EQ(first_idles_seen, RESET_DELAYS * (2 * RESIDUES + 1), "first IDLEs seen");
    `NBK_CHECK(grid_changes > 10000, "too few link_tx changes seen");
  endtask

  initial begin
    string test_name;
    void'(nbk_tb_pkg::tb_seed());
    for (int kind = 0; kind < KINDS; kind++) req_valid[kind] = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (test_name == "reset_grid") run_reset_test();
    else if (test_name == "smoke") run_smoke();
    else if (test_name == "sop_lost") run_sop_lost_test();
    else `NBK_ERROR($sformatf("unknown test %s", test_name));
    `NBK_FINISH;
  end

endmodule
