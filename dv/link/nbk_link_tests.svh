// Link unit tests, included in nbk_link_tb

  localparam int FLIP_CLASSES = 3;
  localparam int STIM_OFFSET = 20;  // stimulus changes in the middle of a character

  string test_name;
  bit traffic_a = 0, traffic_b = 0;
  int group_period_a = 0, group_period_b = 0;
  bit bad_crc_packets = 0;
  bit flips_on = 0;
  int flip_tally[FLIP_CLASSES];
  longint probe_commit_cycle_a;
  bit [15:0] probe_commit_res_a;

  always @(posedge clk) begin
    if (probe_commit_valid_a) begin
      probe_commit_cycle_a <= cycle;
      probe_commit_res_a <= probe_commit_time_a;
    end
  end

  task automatic tick(int count = 1);
    repeat (count) @(posedge clk);
    #100ps;
  endtask

  task automatic wait_for(string what, int limit, ref logic signal, input logic value);
    int waited = 0;
    while (signal !== value) begin
      tick();
      waited++;
      if (waited > limit) begin
        `NBK_ERROR($sformatf("%s not seen within %0d cycles", what, limit));
        return;
      end
    end
  endtask

  // Wait for the middle of a character of transmitter A or B
  task automatic mid_char(bit side_b);
    longint first = side_b ? u_txmon_b.first_commit : u_txmon_a.first_commit;
    do tick(); while ((cycle - first) % NBK_CLOCKS_PER_CHAR != STIM_OFFSET);
  endtask

  function automatic bit [63:0] random_packet(bit [1:0] kind, bit good_crc);
    bit [63:0] data = {$urandom, $urandom};
    data[7:0] = packet_crc(kind, data);
    if (!good_crc) data[7:0] = data[7:0] ^ 8'(1 + $urandom_range(254));
    return data;
  endfunction

  function automatic bit [1:0] random_kind();
    return 2'($urandom_range(2));
  endfunction

  task automatic random_group(bit side_b);
    int choice = $urandom_range(4);
    bit [15:0] age = $urandom_range(3) == 0 ? 16'hFFF0 + 16'($urandom_range(15)) :
        16'($urandom_range(4000));
    bit [15:0] arrival = res_time - 16'($urandom_range(600));
    bit [6:0] id = 7'($urandom);
    case (choice)
      0: if (side_b) u_drv_b.request_sync(age, arrival, id); else u_drv_a.request_sync(age, arrival, id);
      1: if (side_b) u_drv_b.request_trig(age, arrival, id); else u_drv_a.request_trig(age, arrival, id);
      2: if (side_b) u_drv_b.request_reply(arrival, id); else u_drv_a.request_reply(arrival, id);
      3: if (side_b) u_drv_b.request_probe(); else u_drv_a.request_probe();
      default: if (side_b) u_drv_b.request_probe_all(); else u_drv_a.request_probe_all();
    endcase
  endtask

  // Background traffic: packets kept queued, K-groups now and then
  always @(posedge clk) begin
    if (traffic_a && u_drv_a.pending_packets() < 2) begin
      automatic bit [1:0] kind = random_kind();
      u_drv_a.send_packet(random_packet(kind, !bad_crc_packets || $urandom_range(9) != 0), kind);
    end
    if (traffic_b && u_drv_b.pending_packets() < 2) begin
      automatic bit [1:0] kind = random_kind();
      u_drv_b.send_packet(random_packet(kind, !bad_crc_packets || $urandom_range(9) != 0), kind);
    end
    if (traffic_a && group_period_a > 0 && $urandom_range(group_period_a - 1) == 0) random_group(0);
    if (traffic_b && group_period_b > 0 && $urandom_range(group_period_b - 1) == 0) random_group(1);
  end

  // Placed bit flips on the line from A, chosen on the predicted character
  int chars_since_flip = 0;
  always @(u_txmon_a.predicted) begin
    chars_since_flip++;
    if (flips_on && u_txmon_a.pred_ok && chars_since_flip >= 6 && $urandom_range(3) == 0 &&
        (u_txmon_a.pred_mode == NBK_PORT_MODE_NORMAL || !u_txmon_a.pred_late.k)) begin
      automatic int flip_class = $urandom_range(FLIP_CLASSES - 1);
      int position;
      if (u_txmon_a.pred_late.k && flip_class == FLIP_SUBSTITUTE) flip_class = FLIP_CODE;
      position = pick_flip(u_txmon_a.last_code, u_txmon_a.pred_code, u_txmon_a.pred_rd, flip_class,
                           $urandom_range(3));
      if (position >= 0) begin
        u_path_ab.flip_cell(u_txmon_a.pred_commit + NBK_CLOCKS_PER_BIT * position);
        flip_tally[flip_class]++;
        chars_since_flip = 0;
      end
    end
  end

  task automatic reset_all();
    tx_rst_a = 1;
    rx_rst_a = 1;
    tx_rst_b = 1;
    rx_rst_b = 1;
    tick(16);

    // The chip reset restarts the residence counter, so its release is placed
    // where the first edge after it has the counter at a multiple of 4
    while (2'(res_time + 16'd1) != 2'd0) tick();
    tx_rst_a = 0;
    rx_rst_a = 0;
    tx_rst_b = 0;
    rx_rst_b = 0;
  endtask

  task automatic mark_all();
    u_path_ab.mark_counts();
    u_path_ba.mark_counts();
    u_txmon_a.mark_stats();
    u_txmon_b.mark_stats();
  endtask

  task automatic bring_up();
    reset_all();
    wait_for("lock of receiver B", 3000, locked_b, 1'b1);
    wait_for("lock of receiver A", 3000, locked_a, 1'b1);
    tick(200);
    mark_all();
  endtask

  task automatic drain();
    int waited = 0;
    traffic_a = 0;
    traffic_b = 0;
    while (u_drv_a.busy() || u_drv_b.busy() || u_txmon_a.packet_active ||
           u_txmon_b.packet_active) begin
      tick();
      if (++waited > 20000) begin
        `NBK_ERROR("traffic does not drain");
        break;
      end
    end
    tick(800);
  endtask

  task automatic check_all(string label);
    u_path_ab.check_counts(label);
    u_path_ba.check_counts(label);
  endtask

  // K-characters sent by a transmitter at or after a commit edge, XON/XOFF
  // after the first one left out
  function automatic string k_order(bit side_b, longint from);
    string text = "";
    bit fc_seen = 0;
    if (side_b) begin
      foreach (u_txmon_b.sent_log[i]) begin
        if (u_txmon_b.sent_log[i].commit < from || !u_txmon_b.sent_log[i].k) continue;
        if (u_txmon_b.sent_log[i].value == NBK_K_IDLE) continue;
        if (u_txmon_b.sent_log[i].value inside {NBK_K_XON, NBK_K_XOFF}) begin
          if (fc_seen) continue;
          fc_seen = 1;
        end
        text = {text, char_name(1, u_txmon_b.sent_log[i].value), " "};
      end
    end else begin
      foreach (u_txmon_a.sent_log[i]) begin
        if (u_txmon_a.sent_log[i].commit < from || !u_txmon_a.sent_log[i].k) continue;
        if (u_txmon_a.sent_log[i].value == NBK_K_IDLE) continue;
        if (u_txmon_a.sent_log[i].value inside {NBK_K_XON, NBK_K_XOFF}) begin
          if (fc_seen) continue;
          fc_seen = 1;
        end
        text = {text, char_name(1, u_txmon_a.sent_log[i].value), " "};
      end
    end
    return text;
  endfunction

  function automatic longint last_commit(bit side_b, bit [7:0] value, output bit [15:0] res);
    res = 0;
    if (side_b) begin
      for (int i = u_txmon_b.sent_log.size() - 1; i >= 0; i--) begin
        if (u_txmon_b.sent_log[i].k && u_txmon_b.sent_log[i].value == value) begin
          res = u_txmon_b.sent_log[i].commit_res;
          return u_txmon_b.sent_log[i].commit;
        end
      end
    end else begin
      for (int i = u_txmon_a.sent_log.size() - 1; i >= 0; i--) begin
        if (u_txmon_a.sent_log[i].k && u_txmon_a.sent_log[i].value == value) begin
          res = u_txmon_a.sent_log[i].commit_res;
          return u_txmon_a.sent_log[i].commit;
        end
      end
    end
    return -1;
  endfunction

  // Packets and priority

  task automatic test_packets();
    string order, wanted;
    longint from;
    bring_up();

    // Every kind due at one boundary leaves in priority order
    for (int round = 0; round < 4; round++) begin
      automatic bit [1:0] kind = random_kind();
      drain();
      mid_char(0);
      from = cycle + NBK_CLOCKS_PER_CHAR - STIM_OFFSET;
      local_xoff_a = !local_xoff_a;
      u_drv_a.request_sync(16'($urandom_range(900)), res_time - 16'd50, 7'($urandom));
      u_drv_a.request_trig(16'($urandom_range(900)), res_time - 16'd70, 7'($urandom));
      u_drv_a.request_reply(res_time - 16'd90, 7'($urandom));
      u_drv_a.request_probe();
      u_drv_a.request_probe_all();
      u_drv_a.send_packet(random_packet(kind, 1), kind);
      drain();
      order = k_order(0, from);
      wanted = {"SYNC TRIG ", local_xoff_a ? "XOFF" : "XON", " PROBE_REPLY PROBE PROBE_ALL ",
                char_name(1, sop_code(kind)), " "};
      `NBK_CHECK(order == wanted, $sformatf("priority order '%s', expected '%s'", order, wanted));
    end
    local_xoff_a = 0;

    // Packets both ways with K-groups inserted anywhere
    bad_crc_packets = 1;
    group_period_a = 400;
    group_period_b = 700;
    traffic_a = 1;
    traffic_b = 1;
    for (int i = 0; i < 40; i++) begin
      tick(1200 + $urandom_range(600));
      if ($urandom_range(5) == 0) begin
        mid_char(1);
        local_xoff_b = 1;
        tick(400 + $urandom_range(800));
        mid_char(1);
        local_xoff_b = 0;
      end
      if ($urandom_range(4) == 0) begin
        mid_char(0);
        local_resend_a = 1;
        tick();
        local_resend_a = 0;
      end
    end
    drain();
    check_all("packets");
    $display("link_packets: A sent %0d packets, %0d K-groups, %0d inside a packet; B sent %0d packets",
             u_txmon_a.stat_sop, u_txmon_a.stat_kgroups, u_txmon_a.stat_mid_packet,
             u_txmon_b.stat_sop);
    `NBK_CHECK(u_txmon_a.stat_mid_packet >= 20, "too few K-groups inside packets");
    `NBK_CHECK(u_path_ab.exp_crc_bad > 0, "no packet with a bad CRC was sent");
    foreach (u_txmon_a.kinds_sent[value]) begin
      $display("  A sent %0d x %s", u_txmon_a.kinds_sent[value], char_name(1, value));
    end
  endtask

  // Arrival edge minus commit edge for every delay and three phases

  task automatic test_arrival();
    int unsigned phases[3] = '{1300, 7000, 14200};
    bit [7:0] kinds[4] = '{NBK_K_SYNC, NBK_K_TRIG, NBK_K_PROBE_REPLY, NBK_K_PROBE};
    int measured = 0;
    bring_up();
    for (int delay = 0; delay <= 12; delay++) begin
      for (int phase = 0; phase < 3; phase++) begin
        rx_rst_b = 1;
        tick(4);
        u_path_ab.set_line(delay, phases[phase]);
        tick(8 + $urandom_range(39));

        // No character may start within three bits before the release, where sampling is not defined
        while ((cycle + 1 - u_txmon_a.first_commit - delay - 1) % NBK_CLOCKS_PER_CHAR < 12 ||
               (cycle + 1 - u_txmon_a.first_commit - delay - 1) % NBK_CLOCKS_PER_CHAR > 35) tick();
        rx_rst_b = 0;
        $display("link_arrival: delay %0d, phase %0d ps, receiver B out of reset from edge %0d", delay,
                 phases[phase], cycle + 1);
        wait_for("lock after a delay change", 3000, locked_b, 1'b1);
        tick(100);
        foreach (kinds[i]) begin
          int logged = u_path_ab.kg_log.size();
          int waited = 0;
          bit [15:0] commit_res;
          longint commit;
          case (kinds[i])
            NBK_K_SYNC: u_drv_a.request_sync(16'($urandom_range(999)), res_time - 16'd30, 7'(i));
            NBK_K_TRIG: u_drv_a.request_trig(16'($urandom_range(999)), res_time - 16'd30, 7'(i));
            NBK_K_PROBE_REPLY: u_drv_a.request_reply(res_time - 16'd30, 7'(i));
            default: u_drv_a.request_probe();
          endcase
          while (u_path_ab.kg_log.size() == logged && waited < 1000) begin
            tick();
            waited++;
          end
          if (u_path_ab.kg_log.size() == logged) begin
            `NBK_ERROR($sformatf("no %s reported at delay %0d", char_name(1, kinds[i]), delay));
            continue;
          end
          if (kinds[i] == NBK_K_PROBE) commit_res = probe_commit_res_a;
          else commit = last_commit(0, kinds[i], commit_res);
          `NBK_CHECK_EQ(16'(u_path_ab.kg_log[logged].arrival - commit_res), 16'(delay + 1),
                        $sformatf("%s arrival minus commit, line delay %0d cycles, phase %0d ps",
                                  char_name(1, kinds[i]), delay, phases[phase]));
          `NBK_CHECK_EQ(u_path_ab.kg_log[logged].drift, 8'd0, "drift on a steady line");
          measured++;
        end
      end
    end
    $display("link_arrival: %0d arrival edges measured", measured);
  endtask

  // Drift counter following one-cycle delay steps

  task automatic request_one(bit [7:0] value);
    case (value)
      NBK_K_SYNC: u_drv_a.request_sync(16'($urandom_range(999)), res_time - 16'd40, 7'($urandom));
      NBK_K_TRIG: u_drv_a.request_trig(16'($urandom_range(999)), res_time - 16'd40, 7'($urandom));
      NBK_K_PROBE_REPLY: u_drv_a.request_reply(res_time - 16'd40, 7'($urandom));
      default: u_drv_a.request_probe();
    endcase
  endtask

  task automatic settle_and_probe();
    tick(300);
    `NBK_CHECK_EQ(drift_b, u_path_ab.drift_at(cycle), "drift counter after the picker settled");
    request_one(NBK_K_TRIG);
    request_one(NBK_K_PROBE);
    request_one(NBK_K_SYNC);
    tick(700);
  endtask

  task automatic test_drift();
    int steps[12] = '{1, 1, -1, -1, -1, 1, 1, 1, 1, 1, -1, -1};
    bit [7:0] group_kinds[3] = '{NBK_K_TRIG, NBK_K_PROBE_REPLY, NBK_K_SYNC};
    u_path_ab.set_line(5, 6000);
    bring_up();
    traffic_b = 1;

    // Steps on a quiet line from A
    foreach (steps[i]) begin
      mid_char(0);
      u_path_ab.step_delay(steps[i]);
      settle_and_probe();
    end

    // A step between a K-character's arrival and its field check
    for (int round = 0; round < 6; round++) begin
      bit [7:0] value = group_kinds[round % 3];
      int step = round < 3 ? 1 : -1;
      longint commit;
      request_one(value);
      do @(u_txmon_a.predicted); while (!(u_txmon_a.pred_late.k &&
                                          u_txmon_a.pred_late.value == value));
      commit = u_txmon_a.pred_commit;
      while (cycle < commit + u_path_ab.delay_cycles + 1 + 60 + 20 * round) tick();
      u_path_ab.step_delay(step);
      settle_and_probe();
    end

    // A step between a probe and a sync, and between a K-character's commit and its arrival
    for (int round = 0; round < 4; round++) begin
      request_one(NBK_K_PROBE);
      tick(120);
      u_path_ab.step_delay(round % 2 == 0 ? 1 : -1);
      request_one(NBK_K_SYNC);
      do @(u_txmon_a.predicted); while (!(u_txmon_a.pred_late.k &&
                                          u_txmon_a.pred_late.value == NBK_K_SYNC));
      tick(2);
      u_path_ab.step_delay(round % 2 == 0 ? 1 : -1);
      settle_and_probe();
    end
    drain();
    check_all("drift");
    $display("link_drift: receiver B drift %0d, %0d K-groups checked", $signed(drift_b),
             u_path_ab.kg_log.size());
  endtask

  // Flow control

  task automatic xoff_rise_bound(string what, longint from, int bound, bit value);
    int waited = 0;
    while (far_xoff_a !== value && waited <= bound) begin
      tick();
      waited++;
    end
    `NBK_CHECK(far_xoff_a === value, $sformatf("%s: far_xoff of A not %0d within %0d cycles", what,
                                               value, bound));
    $display("%s: far_xoff of A is %0d after %0d cycles", what, value, cycle - from);
  endtask

  task automatic test_xoff();
    int bound_char = NBK_CLOCKS_PER_CHAR + 13 + 52;
    int sop_before, groups_before, position;
    longint start, flipped_commit;
    u_path_ba.set_line(7, 3000);
    u_path_ab.set_line(3, 9000);
    bring_up();

    // XOFF from B stops A at a packet boundary, K-groups go on
    traffic_a = 1;
    for (int episode = 0; episode < 6; episode++) begin
      tick(300 + $urandom_range(500));
      mid_char(1);
      local_xoff_b = 1;
      start = cycle;
      xoff_rise_bound("XOFF", start, bound_char, 1);
      tick(NBK_CLOCKS_PER_PACKET + 100);
      sop_before = u_txmon_a.stat_sop;
      groups_before = u_txmon_a.stat_kgroups;
      `NBK_CHECK(xoff_wait_a === 1'b1, "xoff_wait of A while held");
      request_one(NBK_K_TRIG);
      request_one(NBK_K_SYNC);
      request_one(NBK_K_PROBE);
      tick(800);
      `NBK_CHECK_EQ(u_txmon_a.stat_sop, sop_before, "packets started by A under XOFF");
      `NBK_CHECK_EQ(u_txmon_a.stat_kgroups, groups_before + 3, "K-groups sent by A under XOFF");
      mid_char(1);
      local_xoff_b = 0;
      start = cycle;
      xoff_rise_bound("XON", start, bound_char, 0);
      tick(500);
      `NBK_CHECK(u_txmon_a.stat_sop > sop_before, "A resumes after XON");
    end

    // A flipped XOFF, recovered by the resend
    mid_char(1);
    local_xoff_b = 1;
    do @(u_txmon_b.predicted); while (!u_txmon_b.pred_ok || u_txmon_b.pred_late.value != NBK_K_XOFF);
    position = pick_flip(u_txmon_b.last_code, u_txmon_b.pred_code, u_txmon_b.pred_rd, FLIP_CODE, 1);
    `NBK_CHECK(position >= 0, "a code-error flip for XOFF");
    u_path_ba.flip_cell(u_txmon_b.pred_commit + NBK_CLOCKS_PER_BIT * position);
    tick(600);
    `NBK_CHECK(far_xoff_a === 1'b0, "a flipped XOFF must not set far_xoff");
    mid_char(1);
    local_resend_b = 1;
    tick();
    local_resend_b = 0;
    start = cycle;
    xoff_rise_bound("XOFF resent", start, bound_char, 1);

    // A flipped XON, recovered by the refresh 128 characters later
    tick(400);
    mid_char(1);
    local_xoff_b = 0;
    do @(u_txmon_b.predicted); while (!u_txmon_b.pred_ok || u_txmon_b.pred_late.value != NBK_K_XON);
    position = pick_flip(u_txmon_b.last_code, u_txmon_b.pred_code, u_txmon_b.pred_rd, FLIP_CODE, 2);
    `NBK_CHECK(position >= 0, "a code-error flip for XON");
    flipped_commit = u_txmon_b.pred_commit;
    u_path_ba.flip_cell(flipped_commit + NBK_CLOCKS_PER_BIT * position);
    while (cycle < flipped_commit + NBK_FC_REFRESH_CHARS * NBK_CLOCKS_PER_CHAR) begin
      tick();
      if (far_xoff_a !== 1'b1) begin
        `NBK_ERROR($sformatf("far_xoff of A clears %0d cycles after a flipped XON, logged the refresh",
                             cycle - flipped_commit));
        break;
      end
    end
    xoff_rise_bound("XON refresh", flipped_commit, 13 + 52, 0);

    // Seven back-to-back TRIGs carry XOFF in their fields logged the XOFF character
    tick(600);
    mid_char(1);
    for (int i = 0; i < 7; i++) u_drv_b.request_trig(16'(100 + i), res_time, 7'(i));
    do @(u_txmon_b.predicted); while (!(u_txmon_b.pred_late.k &&
                                        u_txmon_b.pred_late.value == NBK_K_TRIG));
    start = u_txmon_b.pred_commit;
    while (cycle < start + 100) tick();
    local_xoff_b = 1;
    xoff_rise_bound("XOFF in TRIG fields", cycle, 40 + 200 + 13 + 212, 1);
    begin
      bit [15:0] res;
      longint xoff_commit;
      tick(1400);
      xoff_commit = last_commit(1, NBK_K_XOFF, res);
      `NBK_CHECK(xoff_commit > start + 6 * 5 * NBK_CLOCKS_PER_CHAR, $sformatf(
                 "XOFF character at edge %0d, the seventh TRIG starts at %0d", xoff_commit,
                 start + 6 * 5 * NBK_CLOCKS_PER_CHAR));
    end
    mid_char(1);
    local_xoff_b = 0;
    drain();
    check_all("xoff");
  endtask

  // Placed errors: flips on the line from A, then a scripted stream

  task automatic gen_data(int count, int flip_class = -1);
    for (int i = 0; i < count; i++) u_gen_ab.send(0, 8'($urandom), flip_class, 1);
  endtask

  task automatic gen_packet(bit [1:0] kind, int data_chars);
    bit [63:0] data = random_packet(kind, 1);
    u_gen_ab.send(1, sop_code(kind));
    for (int i = 0; i < data_chars; i++) u_gen_ab.send(0, data[63-8*i-:8]);
  endtask

  task automatic gen_wait();
    while (!u_gen_ab.idle()) tick();
    tick(400);
  endtask

  task automatic switch_to_generator();
    longint first;
    rx_rst_b = 1;
    tick(4);
    gen_select_ab = 1;
    first = cycle + 8;
    while (first % NBK_CLOCKS_PER_BIT != grid_phase_a) first++;
    u_gen_ab.start(first);
    tick(16);
    rx_rst_b = 0;
  endtask

  task automatic test_errors();
    bit [63:0] data;
    lock_errors_b = 8'd255;
    u_path_ab.set_line(9, 4000);
    bring_up();

    // Flips on live traffic
    group_period_a = 1200;
    traffic_a = 1;
    traffic_b = 1;
    flips_on = 1;
    tick(90000);
    flips_on = 0;
    drain();
    check_all("flips");
    $display("link_errors: flips placed %0d substitute, %0d disparity, %0d code",
             flip_tally[FLIP_SUBSTITUTE], flip_tally[FLIP_DISPARITY], flip_tally[FLIP_CODE]);
    `NBK_CHECK(u_path_ab.exp_code >= 20 && u_path_ab.exp_disp >= 20 && u_path_ab.exp_crc_bad >= 10 &&
               u_path_ab.exp_field >= 3 && u_path_ab.exp_abort >= 10,
               "too few errors of some class were placed");

    // Scripted aborts and field errors
    switch_to_generator();
    wait_for("lock on the generator", 3000, locked_b, 1'b1);
    tick(100);
    u_path_ab.mark_counts();
    gen_packet(NBK_KIND_CTRL, 3);  // cut by a start-of-packet
    gen_packet(NBK_KIND_HIT, 8);
    gen_packet(NBK_KIND_TAG, 5);  // cut by an idle
    u_gen_ab.send(1, NBK_K_IDLE);
    gen_packet(NBK_KIND_CTRL, 4);  // cut by a code error
    gen_data(1, FLIP_CODE);
    gen_data(3);
    gen_packet(NBK_KIND_HIT, 2);  // cut by K28.7
    u_gen_ab.send(1, 8'hFC);
    gen_data(1);
    data = random_packet(NBK_KIND_TAG, 1);  // code error in a field inside a packet
    u_gen_ab.send(1, NBK_K_SOP_TAG);
    for (int i = 0; i < 3; i++) u_gen_ab.send(0, data[63-8*i-:8]);
    u_gen_ab.send(1, NBK_K_TRIG);
    u_gen_ab.send(0, 8'h12);
    u_gen_ab.send(0, 8'h34, FLIP_CODE, 1);
    u_gen_ab.send(0, 8'h05);
    u_gen_ab.send(0, 8'h00);
    for (int i = 3; i < 8; i++) u_gen_ab.send(0, data[63-8*i-:8]);
    gen_packet(NBK_KIND_CTRL, 2);  // K-character inside a field, then a start-of-packet
    u_gen_ab.send(1, NBK_K_TRIG);
    u_gen_ab.send(0, 8'h77);
    gen_packet(NBK_KIND_CTRL, 8);
    // Disparity error inside a packet, on character 4 or the first later one whose code allows it
    data = random_packet(NBK_KIND_HIT, 1);
    u_gen_ab.send(1, NBK_K_SOP_HIT);
    for (int i = 0; i < 8; i++)
      u_gen_ab.send(0, data[63-8*i-:8], i == 4 ? FLIP_DISPARITY : -1, 0, i >= 4 && i < 7);
    gen_wait();
    check_all("scripted");
    `NBK_CHECK_EQ(u_path_ab.exp_abort, 5, "aborts in the script");
    `NBK_CHECK_EQ(u_path_ab.exp_field, 2, "field errors in the script");
  endtask

  // Lock thresholds

  task automatic lock_config(int commas, int errors, int window);
    gen_wait();
    lock_commas_b = 8'(commas);
    lock_errors_b = 8'(errors);
    lock_window_b = 16'(window);
    tick(4);
  endtask

  task automatic errors_at(int count, int spacing, int flip_class = FLIP_CODE);
    for (int i = 0; i < count; i++) begin
      gen_data(1, flip_class);
      gen_data(spacing - 1);
    end
  endtask

  task automatic expect_locked(bit value, string what);
    gen_wait();
    `NBK_CHECK_EQ(locked_b, value, what);
    `NBK_CHECK_EQ(u_path_ab.model_locked, value, {what, " (model)"});
  endtask

  task automatic gen_idles(int count);
    for (int i = 0; i < count; i++) u_gen_ab.send(1, NBK_K_IDLE);
  endtask

  task automatic test_lock();
    u_path_ab.set_line(6, 11000);
    bring_up();
    lock_config(3, 4, 16);

    // D.21.5 between scripted characters, so that only the script has commas
    u_gen_ab.filler_k = 0;
    u_gen_ab.filler_value = 8'hB5;
    switch_to_generator();

    // Acquisition: three commas, a code or disparity error starts the count again
    gen_data(12);
    gen_idles(1);
    gen_data(2);
    gen_idles(1);
    gen_data(1, FLIP_CODE);
    gen_idles(2);
    gen_data(1, FLIP_DISPARITY);
    gen_idles(1);
    gen_data(2);
    gen_idles(1);
    gen_data(3);
    expect_locked(0, "locked after two commas");
    gen_idles(1);
    gen_data(6);
    expect_locked(1, "locked after three commas");

    // Loss: three errors in the window keep lock, four lose it
    errors_at(3, 4);
    gen_data(20);
    expect_locked(1, "locked after three errors");
    errors_at(4, 3);
    gen_data(8);
    expect_locked(0, "locked after four errors in 16 characters");
    gen_idles(3);
    gen_data(4);
    expect_locked(1, "lock regained");
    errors_at(4, 6);
    gen_data(20);
    expect_locked(1, "locked after four errors spread over two windows");
    errors_at(4, 2, FLIP_DISPARITY);
    gen_data(8);
    expect_locked(0, "locked after four disparity errors");
    gen_idles(3);
    expect_locked(1, "lock regained");

    // Window edge: errors at 0 and 7 of an 8-character window, then at 0 and 8
    lock_config(3, 2, 8);
    errors_at(2, 7);
    gen_data(20);
    expect_locked(0, "locked after two errors seven characters apart");
    gen_idles(3);
    expect_locked(1, "lock regained");
    errors_at(2, 8);
    gen_data(20);
    expect_locked(1, "locked after two errors eight characters apart");

    // Zero acts as one
    lock_config(0, 0, 0);
    rx_rst_b = 1;
    tick(8);
    rx_rst_b = 0;
    gen_data(2);
    gen_idles(1);
    expect_locked(1, "lock on the first comma with commas 0");
    errors_at(1, 4);
    expect_locked(0, "locked after one error with errors 0");
    lock_config(1, 2, 0);
    gen_idles(1);
    expect_locked(1, "lock on one comma with commas 1");
    errors_at(2, 1);
    gen_data(8);
    expect_locked(1, "locked after two errors in a row with window 0");
    $display("link_lock: receiver B lost lock %0d times", u_path_ab.exp_lost);
    `NBK_CHECK_EQ(u_path_ab.seen_lost, u_path_ab.exp_lost, "lock losses");
  endtask

  // Soft link reset of port A in mid-traffic, released at every residue of
  // the bit grid. A keeps its grid, so B stays in step without picker moves.

  task automatic test_reset();
    longint start, release_edge;
    int packets_before;
    int residue_seen[4] = '{0, 0, 0, 0};
    lock_commas_a = 8'd1;
    u_path_ba.set_line(7, 5000);
    u_path_ab.set_line(2, 12000);
    bring_up();
    traffic_a = 1;
    group_period_a = 200;
    for (int round = 0; round < 8; round++) begin
      int line_delay = 7 + round % 4;
      traffic_b = 0;
      tick(1500 + $urandom_range(700));

      // B's character arrives at A in the first cycle after the reset. The
      // line delay from B moves that cycle, and with it the release, round
      // the bit grid. B's flow-control refresh outranks IDLE, so the reset is
      // placed where no refresh is due for a while and that character is a comma.
      do tick(); while (!(u_txmon_a.packet_active && (cycle + NBK_LINK_RESET_CYCLES + 1 -
          u_txmon_b.first_commit - line_delay - 1) % NBK_CLOCKS_PER_CHAR == 0 &&
          !u_drv_b.busy() && u_txmon_b.since_fc < NBK_FC_REFRESH_CHARS - 8));
      u_drv_a.request_reply(res_time - 16'd20, 7'h11);
      tx_rst_a = 1;
      rx_rst_a = 1;
      start = cycle;
      tick(4);
      u_path_ba.set_line(line_delay, 5000);
      tick(NBK_LINK_RESET_CYCLES - 4);
      tx_rst_a = 0;
      rx_rst_a = 0;
      release_edge = start + NBK_LINK_RESET_CYCLES + 1;
      residue_seen[(release_edge - u_txmon_a.grid_phase) % NBK_CLOCKS_PER_BIT]++;

      // The first IDLE starts on the old grid, within a bit of the release
      tick(2 * NBK_CLOCKS_PER_CHAR);
      `NBK_CHECK(u_txmon_a.first_commit >= release_edge, $sformatf(
                 "first character after the reset released at edge %0d not found", release_edge));
      `NBK_CHECK_EQ(u_txmon_a.first_commit % NBK_CLOCKS_PER_BIT, longint'(u_txmon_a.grid_phase),
                    "bit grid phase of the first character after reset");
      $display("link_reset: round %0d, released at edge %0d (grid residue %0d), first commit %0d",
               round, release_edge, (release_edge - u_txmon_a.grid_phase) % NBK_CLOCKS_PER_BIT,
               u_txmon_a.first_commit);

      // A packet from B right behind the comma that arrived first
      packets_before = u_path_ba.total_packets;
      u_drv_b.send_packet(random_packet(NBK_KIND_CTRL, 1), NBK_KIND_CTRL);
      tick(NBK_CLOCKS_PER_PACKET + 200);
      `NBK_CHECK(u_path_ba.total_packets == packets_before + 1, $sformatf(
                 "packet from B after the reset released at edge %0d not delivered", release_edge));
      `NBK_CHECK_EQ(drift_b, u_path_ab.drift_at(cycle), "drift of receiver B after A's reset");
      traffic_b = 1;
    end
    foreach (residue_seen[i]) `NBK_CHECK(residue_seen[i] > 0, $sformatf("no reset released at grid residue %0d", i));
    drain();
    u_path_ab.check_counts("reset");
    $display("link_reset: %0d packets to A, %0d to B", u_path_ba.total_packets,
             u_path_ab.total_packets);
  endtask

  // Bit grid on the residence counter after the first reset

  task automatic test_grid();
    bring_up();
    `NBK_CHECK_EQ(u_txmon_a.grid_res_phase, 2'd1, "residence counter at A's commit edges, modulo 4");
    `NBK_CHECK_EQ(u_txmon_b.grid_res_phase, 2'd1, "residence counter at B's commit edges, modulo 4");
    $display("link_grid: first commit of A at residence %04h, of B at %04h", u_txmon_a.first_commit_res,
             u_txmon_b.first_commit_res);
  endtask

  // PRBS from A into B, flips placed on A's data characters

  task automatic set_mode(bit side_b, bit [1:0] mode);
    mid_char(side_b);
    if (side_b) port_mode_b = mode;
    else port_mode_a = mode;
  endtask

  // The monitor follows the mode change at the boundary the specification
  // gives, and reports any character that disagrees
  task automatic wait_mode(bit side_b, bit [1:0] mode);
    int waited = 0;
    while ((side_b ? u_txmon_b.mode_now : u_txmon_a.mode_now) != mode) begin
      tick();
      if (++waited > 3 * NBK_CLOCKS_PER_PACKET) begin
        `NBK_ERROR($sformatf("transmitter %s not in mode %0d within %0d cycles", side_b ? "B" : "A", mode,
                             waited));
        return;
      end
    end
  endtask

  task automatic prbs_flips(int cycles);
    flips_on = 1;
    tick(cycles);
    flips_on = 0;
    tick(200);
  endtask

  task automatic test_prbs();
    lock_errors_a = 8'd255;
    lock_errors_b = 8'd255;
    u_path_ab.set_line(4, 8000);
    u_path_ba.set_line(6, 2000);
    bring_up();

    // B first, so that its checker sees A's first PRBS character
    set_mode(1, NBK_PORT_MODE_PRBS);
    tick(400);

    // A enters during a packet, which finishes first
    u_drv_a.send_packet(random_packet(NBK_KIND_HIT, 1), NBK_KIND_HIT);
    while (!u_txmon_a.packet_active) tick();
    tick(3 * NBK_CLOCKS_PER_CHAR);
    set_mode(0, NBK_PORT_MODE_PRBS);
    `NBK_CHECK(u_txmon_a.packet_active, "packet of A still on the line at the mode change");
    wait_mode(0, NBK_PORT_MODE_PRBS);
    prbs_flips(40000);

    // K-group requests are dropped and a packet waits
    request_one(NBK_K_TRIG);
    request_one(NBK_K_SYNC);
    request_one(NBK_K_PROBE);
    u_drv_a.request_probe_all();
    u_drv_a.send_packet(random_packet(NBK_KIND_CTRL, 1), NBK_KIND_CTRL);
    tick(800);
    `NBK_CHECK_EQ(u_drv_a.pending_packets(), 1, "packets waiting at A in PRBS mode");

    // Back to normal: the packet leaves. Then in again during a TRIG group.
    set_mode(0, NBK_PORT_MODE_NORMAL);
    tick(2 * NBK_CLOCKS_PER_PACKET);
    `NBK_CHECK_EQ(u_drv_a.pending_packets(), 0, "packets waiting at A in normal mode");
    request_one(NBK_K_TRIG);
    do @(u_txmon_a.predicted); while (!(u_txmon_a.pred_late.k && u_txmon_a.pred_late.value == NBK_K_TRIG));
    tick(NBK_CLOCKS_PER_CHAR + STIM_OFFSET);
    port_mode_a = NBK_PORT_MODE_PRBS;
    `NBK_CHECK(u_txmon_a.fields_left > 0, "TRIG field of A on the line at the mode change");
    tick(4 * NBK_CLOCKS_PER_CHAR);
    `NBK_CHECK_EQ(u_txmon_a.mode_now, NBK_PORT_MODE_PRBS, "mode of A after its TRIG group");
    prbs_flips(30000);

    // Out again, A first, so that B's checker sees A's last PRBS character
    set_mode(0, NBK_PORT_MODE_NORMAL);
    tick(400);
    set_mode(1, NBK_PORT_MODE_NORMAL);
    tick(400);
    drain();
    check_all("prbs");
    $display("link_prbs: A sent %0d PRBS data characters, flips placed %0d substitute, %0d disparity, %0d code",
             u_txmon_a.stat_prbs_chars, flip_tally[FLIP_SUBSTITUTE], flip_tally[FLIP_DISPARITY],
             flip_tally[FLIP_CODE]);
    $display("link_prbs: B checked %0d characters, %0d PRBS bit errors expected, %0d counted, %0d reseeds",
             u_path_ab.prbs_checked, u_path_ab.exp_prbs, u_path_ab.seen_prbs, u_path_ab.prbs_reseeds);
    $display("link_prbs: A checked %0d characters, %0d PRBS bit errors expected, %0d counted",
             u_path_ba.prbs_checked, u_path_ba.exp_prbs, u_path_ba.seen_prbs);
    `NBK_CHECK(u_path_ab.prbs_checked > 1500 && u_path_ab.exp_prbs >= 20 && u_path_ab.exp_code >= 10 &&
               u_path_ab.prbs_reseeds > 0, "too few PRBS characters, errors or reseeds on the line from A");
    `NBK_CHECK(u_path_ba.prbs_checked > 1500, "too few PRBS characters on the line from B");
  endtask

  // Loopback at B: A's decoded characters come back, code errors left out,
  // IDLE only while nothing waits

  localparam int LOOP_LATENCY = 52 + 2 * NBK_CLOCKS_PER_CHAR;
  bit loop_check_on = 0, loop_started = 0;
  int loop_matched = 0, loop_fillers = 0;

  always @(posedge clk) begin
    while (loop_check_on && u_txmon_b.loop_sent.size() > 0) begin
      automatic bit k = u_txmon_b.loop_sent[0].k;
      automatic bit [7:0] value = u_txmon_b.loop_sent[0].value;
      automatic longint commit = u_txmon_b.loop_sent[0].commit;
      automatic bit idle = k && value == NBK_K_IDLE;
      void'(u_txmon_b.loop_sent.pop_front());

      // Until A sends something other than IDLE, IDLEs are not counted
      if (!loop_started) begin
        while (u_path_ab.loop_q.size() > 0 && u_path_ab.loop_q[0].k &&
               u_path_ab.loop_q[0].value == NBK_K_IDLE) void'(u_path_ab.loop_q.pop_front());
        if (u_path_ab.loop_q.size() > 0) loop_started = 1;
        else begin
          `NBK_CHECK(idle, $sformatf("B returns %s at edge %0d before A sent anything but IDLE",
                                     char_name(k, value), commit));
          continue;
        end
      end
      if (u_path_ab.loop_q.size() > 0 && u_path_ab.loop_q[0].k == k &&
          u_path_ab.loop_q[0].value == value) begin
        void'(u_path_ab.loop_q.pop_front());
        loop_matched++;
      end else if (idle) begin
        loop_fillers++;
        if (u_path_ab.loop_q.size() > 0) begin
          `NBK_CHECK(commit <= u_path_ab.loop_q[0].arrival + LOOP_LATENCY, $sformatf(
                     "B returns IDLE at edge %0d while %s, arrived at edge %0d, waits", commit,
                     char_name(u_path_ab.loop_q[0].k, u_path_ab.loop_q[0].value),
                     u_path_ab.loop_q[0].arrival));
        end
      end else begin
        `NBK_ERROR($sformatf("B returns %s at edge %0d, expected %s", char_name(k, value), commit,
                             u_path_ab.loop_q.size() > 0 ? char_name(u_path_ab.loop_q[0].k,
                             u_path_ab.loop_q[0].value) : "nothing"));
        if (u_path_ab.loop_q.size() > 0) void'(u_path_ab.loop_q.pop_front());
      end
    end
  end

  task automatic test_loopback();
    int left = 0;
    lock_errors_a = 8'd255;
    lock_errors_b = 8'd255;
    u_path_ab.set_line(5, 3000);
    u_path_ba.set_line(8, 10000);
    bring_up();

    // B enters at the end of its own packet while A is quiet. Its later
    // packets wait and its K-group requests are dropped.
    traffic_b = 1;
    group_period_b = 300;
    while (!u_txmon_b.packet_active) tick();
    tick(2 * NBK_CLOCKS_PER_CHAR);
    u_txmon_b.loop_sent.delete();
    u_path_ab.loop_q.delete();
    loop_check_on = 1;
    set_mode(1, NBK_PORT_MODE_LOOPBACK);
    `NBK_CHECK(u_txmon_b.packet_active, "packet of B still on the line at the mode change");
    wait_mode(1, NBK_PORT_MODE_LOOPBACK);

    // Traffic from A with flips, returned by B
    group_period_a = 300;
    traffic_a = 1;
    flips_on = 1;
    tick(50000);
    flips_on = 0;
    traffic_a = 0;
    while (u_drv_a.busy() || u_txmon_a.packet_active) tick();
    tick(800);
    `NBK_CHECK(u_drv_b.pending_packets() > 0, "no packet waits at B in loopback");

    // B back to normal, its waiting packets leave
    group_period_b = 0;
    set_mode(1, NBK_PORT_MODE_NORMAL);
    tick(800);
    loop_check_on = 0;
    foreach (u_path_ab.loop_q[i]) if (!(u_path_ab.loop_q[i].k && u_path_ab.loop_q[i].value == NBK_K_IDLE)) left++;
    `NBK_CHECK_EQ(left, 0, "characters decoded by B in loopback and never returned");
    drain();
    check_all("loopback");
    $display("link_loopback: B returned %0d characters and %0d filling IDLEs, left out %0d with a code error",
             loop_matched, loop_fillers, u_path_ab.loop_dropped);
    $display("link_loopback: flips placed %0d substitute, %0d disparity, %0d code", flip_tally[FLIP_SUBSTITUTE],
             flip_tally[FLIP_DISPARITY], flip_tally[FLIP_CODE]);
    `NBK_CHECK(loop_matched > 1000 && u_path_ab.loop_dropped >= 10, "too few characters returned or left out");
  endtask

  // Throughput and flow-control share

  task automatic test_throughput();
    int back_to_back = 0, with_fc = 0, other = 0;
    real share;
    bring_up();
    traffic_a = 1;
    tick(200);
    u_txmon_a.mark_stats();
    tick(120000);
    traffic_a = 0;
    for (int i = 1; i < u_txmon_a.sop_commits.size(); i++) begin
      longint gap = u_txmon_a.sop_commits[i] - u_txmon_a.sop_commits[i-1];
      if (gap == NBK_CLOCKS_PER_PACKET) back_to_back++;
      else if (gap == NBK_CLOCKS_PER_PACKET + NBK_CLOCKS_PER_CHAR) with_fc++;
      else other++;
    end
    share = 100.0 * u_txmon_a.stat_fc / u_txmon_a.stat_chars;
    $display("link_throughput: %0d packets, %0d gaps of 360 cycles, %0d of 400 (one XON/XOFF), %0d other",
             u_txmon_a.sop_commits.size(), back_to_back, with_fc, other);
    $display("link_throughput: %.1f cycles a packet without flow control, flow control %0d of %0d characters = %.2f%%",
             1.0 * (u_txmon_a.sop_commits[$] - u_txmon_a.sop_commits[0] -
             with_fc * NBK_CLOCKS_PER_CHAR) / (u_txmon_a.sop_commits.size() - 1), u_txmon_a.stat_fc,
             u_txmon_a.stat_chars, share);
    `NBK_CHECK_EQ(other, 0, "packet gaps other than 360 or 400 cycles");
    `NBK_CHECK(with_fc <= u_txmon_a.stat_fc && with_fc + 2 >= u_txmon_a.stat_fc,
               "gaps of 400 cycles, one for each XON/XOFF");
    `NBK_CHECK(share < 1.0, $sformatf("flow-control share %.2f%% is not under 1%%", share));
    `NBK_CHECK(back_to_back > 250, "too few back-to-back packets");
    drain();
    check_all("throughput");
  endtask

  // Far-end XOFF given up without lock. A holds B's transmitter with XOFF,
  // then receiver B loses lock by code errors, by a dead line and by a soft
  // reset of the receiver. Each time far_xoff of B must return to XON in the
  // cycle after the first one without lock (the first one in reset), the
  // held packet must start, and after the relock the state must stay XON
  // until A's next flow-control character.

  localparam int UNLOCK_ERRORS = 3;
  localparam int FAR_BOUND = NBK_CLOCKS_PER_CHAR + 13 + 52;

  task automatic hold_b_by_xoff(string what, output int sop_before);
    mid_char(0);
    local_xoff_a = 1;
    wait_for({what, ": XOFF from A at B"}, FAR_BOUND, far_xoff_b, 1'b1);
    sop_before = u_txmon_b.stat_sop;
    u_drv_b.send_packet(random_packet(NBK_KIND_CTRL, 1), NBK_KIND_CTRL);
    tick(NBK_CLOCKS_PER_PACKET);
    `NBK_CHECK(xoff_wait_b === 1'b1 && u_drv_b.pending_packets() == 1 &&
               u_txmon_b.stat_sop == sop_before, $sformatf(
               "%s: B does not hold its packet under XOFF (xoff_wait %b, %0d waiting, %0d started)",
               what, xoff_wait_b, u_drv_b.pending_packets(), u_txmon_b.stat_sop - sop_before));
  endtask

  // Code errors on A's next characters, as many as B needs to lose lock
  task automatic flip_until_unlocked();
    int placed = 0;
    while (placed < UNLOCK_ERRORS) begin
      int position;
      @(u_txmon_a.predicted);
      if (!u_txmon_a.pred_ok) continue;
      position = pick_flip(u_txmon_a.last_code, u_txmon_a.pred_code, u_txmon_a.pred_rd, FLIP_CODE,
                           placed);
      if (position < 0) continue;
      u_path_ab.flip_cell(u_txmon_a.pred_commit + NBK_CLOCKS_PER_BIT * position);
      placed++;
    end
  endtask

  // The line from A dies or comes back at the start of A's next character
  task automatic line_ab_dead(bit dead);
    @(u_txmon_a.predicted);
    u_path_ab.set_dead(dead, u_txmon_a.pred_commit);
  endtask

  // The held packet starts at B's first character boundary that sees XON, or
  // at the next one if a flow-control character is due there
  task automatic expect_held_start(string what, int sop_before, longint xon_from);
    longint commit;
    int waited = 0;
    while (u_txmon_b.stat_sop == sop_before && waited < 3 * NBK_CLOCKS_PER_CHAR) begin
      tick();
      waited++;
    end
    if (u_txmon_b.stat_sop == sop_before) begin
      `NBK_ERROR($sformatf("%s: the packet held at B does not start after far_xoff cleared in cycle %0d",
                           what, xon_from));
      return;
    end
    commit = u_txmon_b.sop_commits[$];
    `NBK_CHECK(commit > xon_from && commit <= xon_from + 2 * NBK_CLOCKS_PER_CHAR + 1, $sformatf(
               "%s: the packet held at B starts at edge %0d, far_xoff cleared in cycle %0d", what,
               commit, xon_from));
    $display("link_unlock_xon: %s, far_xoff of B cleared in cycle %0d, held packet started at edge %0d",
             what, xon_from, commit);
  endtask

  // First XON or XOFF that A committed at or after an edge, -1 for none
  function automatic longint first_fc_commit(longint from);
    foreach (u_txmon_a.sent_log[i])
      if (u_txmon_a.sent_log[i].commit >= from && u_txmon_a.sent_log[i].k &&
          u_txmon_a.sent_log[i].value inside {NBK_K_XON, NBK_K_XOFF})
        return u_txmon_a.sent_log[i].commit;
    return -1;
  endfunction

  // After the relock B keeps XON though A is at XOFF, until A sends its
  // state again: here a resent XOFF, then a XON
  task automatic follow_after_relock(string what, longint unlocked);
    longint relocked, resend, rise;
    wait_for({what, ": relock of receiver B"}, 4000, locked_b, 1'b1);
    relocked = cycle;
    tick(200);

    // A's last XOFF went out before the loss of lock and its refresh is far off
    `NBK_CHECK(first_fc_commit(unlocked - NBK_CLOCKS_PER_CHAR) < 0, $sformatf(
               "%s: A sent XON or XOFF at edge %0d, between the loss of lock and the resend",
               what, first_fc_commit(unlocked - NBK_CLOCKS_PER_CHAR)));
    `NBK_CHECK(local_xoff_a && far_xoff_b === 1'b0, $sformatf(
               "%s: far_xoff of B is %b 200 cycles after the relock in cycle %0d", what, far_xoff_b,
               relocked));
    mid_char(0);
    resend = cycle;
    local_resend_a = 1;
    tick();
    local_resend_a = 0;
    wait_for({what, ": resent XOFF from A at B"}, FAR_BOUND, far_xoff_b, 1'b1);
    rise = cycle;
    `NBK_CHECK(first_fc_commit(resend) > resend && first_fc_commit(resend) < rise, $sformatf(
               "%s: far_xoff of B set in cycle %0d, A's next flow-control character at edge %0d",
               what, rise, first_fc_commit(resend)));
    mid_char(0);
    local_xoff_a = 0;
    wait_for({what, ": XON from A at B"}, FAR_BOUND, far_xoff_b, 1'b0);
    $display("link_unlock_xon: %s, relocked in cycle %0d, far_xoff set again in cycle %0d by the XOFF of edge %0d",
             what, relocked, rise, first_fc_commit(resend));
  endtask

  task automatic test_unlock_xon();
    int sop_before;
    longint unlocked, xon_from, reset_at;
    lock_errors_b = 8'(UNLOCK_ERRORS);
    lock_window_b = 16'd16;
    u_path_ab.set_line(6, 7000);
    u_path_ba.set_line(4, 3000);
    bring_up();

    // Code errors
    hold_b_by_xoff("code errors", sop_before);
    flip_until_unlocked();
    wait_for("code errors: loss of lock of receiver B", 3 * NBK_CLOCKS_PER_CHAR + 60, locked_b, 1'b0);
    unlocked = cycle;
    `NBK_CHECK(far_xoff_b === 1'b1, "code errors: far_xoff of B in the first cycle without lock");
    wait_for("code errors: XON at B after the loss of lock", 4, far_xoff_b, 1'b0);
    xon_from = cycle;
    `NBK_CHECK_EQ(xon_from, unlocked + 1, "code errors: cycle in which far_xoff of B returns to XON");
    expect_held_start("code errors", sop_before, xon_from);
    follow_after_relock("code errors", unlocked);
    tick(400);

    // Dead line, revived once the held packet has started
    hold_b_by_xoff("dead line", sop_before);
    line_ab_dead(1);
    wait_for("dead line: loss of lock of receiver B", (UNLOCK_ERRORS + 2) * NBK_CLOCKS_PER_CHAR + 60,
             locked_b, 1'b0);
    unlocked = cycle;
    `NBK_CHECK(far_xoff_b === 1'b1, "dead line: far_xoff of B in the first cycle without lock");
    wait_for("dead line: XON at B after the loss of lock", 4, far_xoff_b, 1'b0);
    xon_from = cycle;
    `NBK_CHECK_EQ(xon_from, unlocked + 1, "dead line: cycle in which far_xoff of B returns to XON");
    expect_held_start("dead line", sop_before, xon_from);
    tick(NBK_CLOCKS_PER_PACKET);
    `NBK_CHECK(locked_b === 1'b0 && far_xoff_b === 1'b0, "dead line: B relocked or XOFF on a dead line");
    line_ab_dead(0);
    follow_after_relock("dead line", unlocked);
    tick(400);

    // Soft reset of receiver B: XON from its first cycle in reset
    hold_b_by_xoff("receiver reset", sop_before);
    mid_char(1);
    rx_rst_b = 1;
    reset_at = cycle + 1;
    `NBK_CHECK(far_xoff_b === 1'b1, "receiver reset: far_xoff of B before the reset");
    tick();
    `NBK_CHECK(far_xoff_b === 1'b0 && locked_b === 1'b0, $sformatf(
               "receiver reset: far_xoff %b locked %b in the first cycle in reset (%0d)", far_xoff_b,
               locked_b, cycle));
    expect_held_start("receiver reset", sop_before, reset_at);
    while (cycle < reset_at + NBK_LINK_RESET_CYCLES) tick();
    rx_rst_b = 0;
    follow_after_relock("receiver reset", reset_at);

    drain();
    check_all("unlock_xon");
    $display("link_unlock_xon: %0d returns to XON by loss of lock expected on the line from A, %0d lock losses",
             u_path_ab.exp_far_unlocked, u_path_ab.exp_lost);
    `NBK_CHECK_EQ(u_path_ab.exp_far_unlocked, 2, "returns to XON by loss of lock");
    `NBK_CHECK_EQ(u_path_ab.exp_lost, 2, "lock losses of receiver B");
  endtask

  initial begin
    void'($urandom(nbk_tb_pkg::tb_seed()));
    if (!$value$plusargs("test=%s", test_name)) test_name = "packets";
    $display("link test %s, seed %0d", test_name, nbk_tb_pkg::tb_seed());
    case (test_name)
      "packets": test_packets();
      "arrival": test_arrival();
      "drift": test_drift();
      "xoff": test_xoff();
      "errors": test_errors();
      "lock": test_lock();
      "reset": test_reset();
      "throughput": test_throughput();
      "grid": test_grid();
      "prbs": test_prbs();
      "loopback": test_loopback();
      "unlock_xon": test_unlock_xon();
      default: `NBK_ERROR($sformatf("unknown test %s", test_name));
    endcase
    `NBK_FINISH;
  end
