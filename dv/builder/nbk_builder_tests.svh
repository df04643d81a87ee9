// Packet builder tests, selected by +test=<name>

  // Worked examples of the interface specification
  task automatic test_example();
    event_t first, second;
    chip_id = 7'd3;
    mode_delta = 1;
    step(2);

    // Pair example: a single packet, then a two-sample hit as a pair
    send_reference(hit_event(5, 24'h012345, 8'h9A, 0));
    ready_mode = READY_OFF;
    send(hit_event(6, 24'h012347, 8'h3C, 0));
    send(hit_event(6, 24'h012347, 8'h3D, 1));
    settle();
    drain();
    expect_tail("SP", "pair example");
    check_seen(64'h00314048D166803A, "single packet of the pair example");
    check_seen(64'h00318F010C7A01F3, "pair packet of the pair example");

    // Fine-time example: a tagged sample 0 and an untagged sample 1 never pair
    first = hit_event(5, 24'h012345, 8'h9A, 0, 1, 2'd2, 1, 3'd5, 0);
    second = hit_event(5, 24'h012345, 8'h3C, 1, 1, 2'd2);
    send_reference(sync_marker(32'd100, 7'd1, 2'd1));
    ready_mode = READY_OFF;
    send(first);
    send(second);
    settle();
    drain();
    expect_tail("TS", "fine-time example with delta coding");

    // The same four records without delta coding
    seen_packets.delete();
    mode_delta = 0;
    send(sync_marker(32'd100, 7'd2, 2'd2));
    send(hit_event(5, 24'h012345, 8'h9A, 0));
    send(hit_event(6, 24'h012347, 8'h3C, 0));
    send(hit_event(6, 24'h012347, 8'h3D, 1));
    send(sync_marker(32'd100, 7'd3, 2'd3));
    send(first);
    send(second);
    ready_mode = READY_OFF;
    step(30);
    drain();
    expect_tail("cSSScTS", "examples without delta coding");
    check_seen(64'h00314048D166803A, "single packet without delta coding");
    check_seen(64'h00314048D166A5F4, "with_tag packet of the fine-time example");
    check_seen(64'h00314048D14F18E8, "untagged packet of the fine-time example");
  endtask

  // Deltas of 0, 127 and 128 for A and B, in ticks and in quarter ticks
  task automatic test_deltas();
    int values[3] = '{0, 127, 128};
    longint base = 64'h20000;
    mode_delta = 1;
    step(2);
    for (int fine = 0; fine < 2; fine++) begin
      send_reference(sync_marker(32'd7, 7'(fine + 1), 2'(fine + 1)));
      foreach (values[i]) begin
        foreach (values[j]) begin
          longint t0 = base * (fine ? 4 : 1);
          longint ta = t0 + values[i];
          longint tb = ta + values[j];
          event_t r, a, b;
          if (fine) begin
            r = hit_event(1, 24'(t0 / 4), 8'h11, 0, 1, 2'(t0 % 4));
            a = hit_event(2, 24'(ta / 4), 8'h22, 0, 1, 2'(ta % 4));
            b = hit_event(3, 24'(tb / 4), 8'h33, 0, 1, 2'(tb % 4));
          end else begin
            r = hit_event(1, 24'(t0), 8'h11, 0);
            a = hit_event(2, 24'(ta), 8'h22, 0);
            b = hit_event(3, 24'(tb), 8'h33, 0);
          end
          held_pair(r, a, b, (values[i] <= 127 && values[j] <= 127) ? "SP" : "SSS",
                    $sformatf("%s delta A %0d delta B %0d", fine ? "quarter ticks" : "ticks",
                              values[i], values[j]));
          base += 1000;
        end
      end
    end

    // Differences whose low seven bits are small
    held_pair(hit_event(1, 24'h100000, 8'h11, 0), hit_event(2, 24'h110003, 8'h22, 0),
              hit_event(3, 24'h110004, 8'h33, 0), "SSS", "delta A of 10003");
    held_pair(hit_event(1, 24'h120000, 8'h11, 0), hit_event(2, 24'h120001, 8'h22, 0),
              hit_event(3, 24'h120082, 8'h33, 0), "SSS", "delta B of 81");
    held_pair(hit_event(1, 24'h130000, 8'h11, 0), hit_event(2, 24'h130100, 8'h22, 0),
              hit_event(3, 24'h130101, 8'h33, 0), "SSS", "delta A of 100");
    held_pair(hit_event(1, 24'h140000, 8'h11, 0, 1, 2'd3), hit_event(2, 24'h140020, 8'h22, 0, 1, 2'd0),
              hit_event(3, 24'h140020, 8'h33, 0, 1, 2'd1), "SP", "delta A of 7D quarter ticks across a stamp step of 20");
    held_pair(hit_event(1, 24'h150000, 8'h11, 0, 1, 2'd3), hit_event(2, 24'h150040, 8'h22, 0, 1, 2'd0),
              hit_event(3, 24'h150040, 8'h33, 0, 1, 2'd1), "SSS", "delta A of FD quarter ticks");
    held_pair(hit_event(1, 24'h160000, 8'h11, 0, 1, 2'd1), hit_event(2, 24'h16001F, 8'h22, 0, 1, 2'd0),
              hit_event(3, 24'h16001F, 8'h33, 0, 1, 2'd1), "SP", "delta A of 7B quarter ticks");

    expect_tally(why_sole[WHY_DELTA_A] > 0 && why_sole[WHY_DELTA_B] > 0, "delta of 128");
    expect_tally(pairs_by_format[1] > 0 && pairs_by_format[2] > 0, "pairs in both units");
  endtask

  // Sample index rule and the builder's own checks of time and format
  task automatic test_sample_index();
    logic [23:0] t = 24'h030000;
    mode_delta = 1;
    step(2);

    held_pair(hit_event(7, t, 8'h01, 0), hit_event(7, t, 8'h02, 0), hit_event(8, t + 1, 8'h03, 0),
              "SSS", "injected A on the channel and time of its reference");
    t += 100;
    held_pair(hit_event(3, t, 8'h01, 0), hit_event(7, t + 2, 8'h02, 0),
              hit_event(7, t + 2, 8'h03, 0), "SSS", "injected B on the channel and time of A");
    t += 100;
    held_pair(hit_event(7, t, 8'h01, 3), hit_event(7, t, 8'h02, 0), hit_event(9, t + 1, 8'h03, 0),
              "SSS", "A read as a fifth sample");
    t += 100;
    held_pair(hit_event(7, t, 8'h01, 2), hit_event(7, t, 8'h02, 3), hit_event(7, t, 8'h03, 0),
              "SSS", "B read as a fifth sample");
    t += 100;
    held_pair(hit_event(7, t, 8'h01, 1), hit_event(7, t, 8'h02, 2), hit_event(7, t, 8'h03, 3),
              "SP", "samples 2 and 3 of one hit");
    t += 100;
    held_pair(hit_event(1, t, 8'h01, 0), hit_event(4, t + 3, 8'h02, 0),
              hit_event(4, t + 3, 8'h03, 1), "SP", "samples 0 and 1 of a new hit");
    t += 100;
    held_pair(hit_event(1, t, 8'h01, 0), hit_event(4, t + 3, 8'h02, 0),
              hit_event(4, t + 10, 8'h03, 0), "SP", "a later hit on the same channel");
    t += 100;
    held_pair(hit_event(1, t, 8'h01, 0), hit_event(4, t + 3, 8'h02, 0),
              hit_event(4, t + 5, 8'h03, 1), "SSS", "sample 1 at another time");
    t += 100;
    held_pair(hit_event(1, t, 8'h01, 1), hit_event(4, t, 8'h02, 1), hit_event(5, t + 1, 8'h03, 0),
              "SSS", "sample 1 on another channel");
    t += 100;
    held_pair(hit_event(1, t + 10, 8'h01, 0), hit_event(2, t + 5, 8'h02, 0),
              hit_event(3, t + 6, 8'h03, 0), "SSS", "A older than its reference");
    t += 100;
    held_pair(hit_event(1, t, 8'h01, 0), hit_event(2, t + 5, 8'h02, 0),
              hit_event(3, t + 4, 8'h03, 0), "SSS", "B older than A");
    held_pair(hit_event(1, 24'hFFFFFE, 8'h01, 0), hit_event(2, 24'h000003, 8'h02, 0),
              hit_event(3, 24'h000004, 8'h03, 0), "SSS", "A past the 24-bit wrap of its reference");
    // Fine-time bit differs while the times in quarter ticks and in ticks are close
    held_pair(hit_event(1, 24'h030C00, 8'h01, 0), hit_event(2, 24'h00C300, 8'h02, 0, 1, 2'd1),
              hit_event(3, 24'h00C300, 8'h03, 0, 1, 2'd2), "SSS",
              "A with fine time, its reference without");
    held_pair(hit_event(1, 24'h00C340, 8'h01, 0, 1, 2'd0), hit_event(2, 24'h00C340, 8'h02, 0, 1, 2'd3),
              hit_event(3, 24'h030D05, 8'h03, 0), "SSS", "B without fine time, A with");
    t += 100;
    held_pair(hit_event(5, t, 8'h01, 0, 1, 2'd2, 1, 3'd5), hit_event(5, t, 8'h02, 1, 1, 2'd2),
              hit_event(5, t, 8'h03, 2, 1, 2'd2), "TP", "samples 1 and 2 after a tagged sample 0");
    t += 100;
    held_pair(hit_event(5, t, 8'h01, 0, 1, 2'd2, 1, 3'd5), hit_event(5, t, 8'h02, 0, 1, 2'd2),
              hit_event(6, t, 8'h03, 0, 1, 2'd2), "TSS", "sample 0 at the time of a with_tag reference");

    expect_tally(why_sole[WHY_INDEX_A] > 0 && why_sole[WHY_INDEX_B] > 0, "sample index rule");
    expect_tally(why_sole[WHY_SMALLER_A] > 0 && why_sole[WHY_SMALLER_B] > 0, "time smaller");
    expect_tally(why_sole[WHY_FINE] > 0, "fine-time bit differs");
  endtask

  // Close untagged records on different channels
  task automatic send_close(input int count, input int first_channel = 0);
    for (int i = 0; i < count; i++) begin
      stream_stamp += 1 + (i % 3);
      send(hit_event((first_channel + i) % 64, 24'(stream_stamp), 8'(i), 0));
    end
  endtask

  // Holds the output, then gives it one cycle in every period until the builder is empty
  task automatic held_run(input int period);
    int waited = 0;
    ready_mode = READY_OFF;
    step(20);
    ready_mode   = READY_PULSES;
    pulse_period = period;
    while (!builder_idle() && waited < 20000) begin
      step(1);
      waited++;
    end
    drain();
  endtask

  function automatic int records_in(input string packets);
    int total = 0;
    foreach (packets[i]) total += (packets[i] == "P") ? 2 : (packets[i] == "c") ? 0 : 1;
    return total;
  endfunction

  task automatic test_held();
    string pattern;
    mode_delta = 1;
    step(2);
    send_reference(hit_event(9, 24'h040000, 8'h01, 0));
    stream_stamp = 64'h040000;
    hit_log = "";
    ready_mode = READY_OFF;
    send_close(62);
    held_run(3);
    pattern = {{15{"P"}}, "S", {15{"P"}}, "S"};
    `NBK_CHECK(hit_log == pattern, $sformatf("held output: packets '%s', expected '%s'", hit_log,
                                             pattern));
    `NBK_CHECK_EQ(records_in(hit_log.substr(0, 15)), 31, "records in the first 16 hit packets");

    // Longer periods and long holds give the same packets
    for (int period = 4; period <= 40; period += 12) begin
      send_reference(hit_event(9, 24'h050000 + 24'(period), 8'h01, 0));
      stream_stamp = 64'h050000 + period;
      hit_log = "";
      ready_mode = READY_OFF;
      send_close(31);
      held_run(period);
      `NBK_CHECK(hit_log == {{15{"P"}}, "S"},
                 $sformatf("period %0d: packets '%s'", period, hit_log));
    end
  endtask

  // The bound of 15 pairs, and its reset by a tagged single packet
  task automatic test_bound();
    mode_delta = 1;
    step(2);
    send_reference(hit_event(9, 24'h060000, 8'h01, 0));
    stream_stamp = 64'h060000;
    hit_log = "";
    ready_mode = READY_OFF;
    send_close(6);
    stream_stamp++;
    send(hit_event(40, 24'(stream_stamp), 8'hEE, 0, 0, 0, 1, 3'd2, 1));
    send_close(33, 10);
    held_run(8);
    `NBK_CHECK(hit_log == {"PPPT", {15{"P"}}, "SP"},
               $sformatf("bound after a with_tag single: packets '%s'", hit_log));

    // Tagged records never pair, in the lane or in the stage
    held_pair(hit_event(1, 24'h070000, 8'h01, 0), hit_event(2, 24'h070001, 8'h02, 0, 0, 0, 1, 3'd1),
              hit_event(3, 24'h070002, 8'h03, 0), "STS", "with_tag A");
    held_pair(hit_event(1, 24'h070100, 8'h01, 0), hit_event(2, 24'h070101, 8'h02, 0),
              hit_event(3, 24'h070102, 8'h03, 0, 0, 0, 1, 3'd1), "SST", "with_tag B");
    held_pair(hit_event(1, 24'h070200, 8'h01, 0), hit_event(2, 24'h070201, 8'h02, 0, 0, 0, 1, 3'd1),
              hit_event(2, 24'h070201, 8'h03, 1, 0, 0, 1, 3'd1), "STT", "two with_tag samples");
    held_pair(hit_event(1, 24'h070300, 8'h01, 0), hit_event(2, 24'h070301, 8'h02, 0, 1, 2'd1, 1),
              hit_event(2, 24'h070301, 8'h03, 1, 1, 2'd1), "STS", "with_tag fine sample 0, then sample 1");
    expect_tally(why_sole[WHY_BOUND] > 0 && why_sole[WHY_TAGGED] > 0, "bound and with_tag records");
  endtask

  // Reference cuts at every builder position, then at random
  task automatic cut_case(input at_t position, input string pattern, input int count);
    send_reference(hit_event(9, 24'(stream_stamp), 8'h01, 0));
    hit_log = "";
    ready_mode = READY_OFF;
    cut_position = position;
    if (position == AT_EMPTY) step(3);
    send_close(count, 20);
    held_run(8);
    `NBK_CHECK(cut_position < 0, $sformatf("cut at %s fired", position.name()));
    `NBK_CHECK(hit_log == pattern, $sformatf("cut at %s: packets '%s', expected '%s'",
                                             position.name(), hit_log, pattern));
    cut_position = -1;
  endtask

  task automatic control_case(input event_t control, input int count_before, input int count_after,
                              input string pattern, input string what);
    send_reference(hit_event(9, 24'(stream_stamp), 8'h01, 0));
    hit_log = "";
    ready_mode = READY_OFF;
    send_close(count_before, 30);
    send(control);
    send_close(count_after, 40);
    held_run(8);
    `NBK_CHECK(hit_log == pattern, $sformatf("%s: packets '%s', expected '%s'", what, hit_log,
                                             pattern));
  endtask

  task automatic test_cuts();
    mode_delta = 1;
    stream_stamp = 64'h080000;
    step(2);

    // A cut in the cycle the pair would form: both records leave single
    cut_case(AT_PAIR_CYCLE, "SSSP", 5);
    // A cut as the first record is taken: it cannot be A, but is the reference of the next
    cut_case(AT_TAKE, "SP", 3);
    // A cut while the first record is in the stage, as the second is taken
    cut_case(AT_STAGE, "SSP", 4);
    // A cut while a pair waits in the lane and a record in the stage
    cut_case(AT_LANE_PAIR, "PSSP", 6);
    // A cut with the builder empty
    cut_case(AT_EMPTY, "SP", 3);

    // Drop runs and markers cut the reference of the next hit record, summaries do not
    control_case(drop_run(24'(stream_stamp), 10'd5), 2, 4, "PcSPS", "drop run");
    control_case(time_marker(8'h01, 2'd0), 2, 4, "PcSPS", "time marker");
    control_case(sync_marker(32'd1000, 7'd5, 2'd1), 2, 4, "PcSPS", "sync marker");
    control_case(summary_event(7'd9, 16'd2), 2, 4, "PcPP", "trigger summary");
    control_case(drop_run(24'(stream_stamp), 10'd5), 1, 3, "ScSP", "drop run after one record");
    control_case(time_marker(8'h02, 2'd1), 0, 3, "cSP", "time marker with the builder empty");
    control_case(sync_marker(32'd9, 7'd6, 2'd2), 1, 3, "ScSP", "sync marker after one record");
    control_case(summary_event(7'd10, 16'd1), 1, 3, "ScPS", "trigger summary after one record");
    control_case(summary_event(7'd11, 16'd1), 0, 3, "cPS", "trigger summary with the builder empty");

    // A cut as a summary is taken: no hit record is taken in that cycle
    send_reference(hit_event(9, 24'(stream_stamp), 8'h01, 0));
    hit_log = "";
    ready_mode = READY_OFF;
    cut_position = AT_TAKE;
    send(summary_event(7'd12, 16'd1));
    send_close(3, 50);
    held_run(8);
    `NBK_CHECK(hit_log == "cSP",
               $sformatf("cut as a summary is taken: packets '%s'", hit_log));

    // Reset with records waiting
    send_reference(hit_event(9, 24'(stream_stamp), 8'h01, 0));
    ready_mode = READY_OFF;
    send_close(5);
    step(20);
    chip_reset();
    mode_delta = 1;
    hit_log = "";
    ready_mode = READY_OFF;
    send_close(5);
    held_run(8);
    `NBK_CHECK(hit_log == "SPP", $sformatf("after reset: packets '%s'", hit_log));

    // Cuts, controls and resets at random against a pulsed output
    gap_percent = 20;
    cut_percent = 40;
    stream_gap_max = 4;
    stream_tag_percent = 5;
    stream_control_percent = 8;
    for (int round = 0; round < 6; round++) begin
      ready_mode   = (round % 2) ? READY_RANDOM : READY_PULSES;
      pulse_period = 3 + round;
      ready_percent = 30;
      run_random(150);
      if (round == 2) chip_reset();
      mode_delta = 1;
    end
    cut_percent = 0;
    for (int p = 0; p < AT_COUNT; p++) begin
      at_t at = at_t'(p);
      expect_tally(cut_at[p] > 0, $sformatf("cut at %s", at.name()));
    end
    for (int l = LOST_RESET; l < LOST_COUNT; l++) begin
      lost_t lost = lost_t'(l);
      expect_tally(lost_seen[l] > 0, $sformatf("record without reference by %s", lost.name()));
    end
    expect_tally(why_sole[WHY_CUT] > 0, "cut in the pair cycle alone");
  endtask

  // Ticks, quarter ticks and a change of format at a sync marker
  task automatic test_fine();
    mode_delta = 1;
    step(2);
    stream_gap_max = 30;
    stream_tag_percent = 10;
    stream_control_percent = 0;
    for (int round = 0; round < 8; round++) begin
      stream_epoch++;
      stream_sequence++;
      stream_fine = round % 2;
      send(sync_marker(32'd5000, 7'(stream_sequence), 2'(stream_epoch)));
      ready_mode = (round < 4) ? READY_PULSES : READY_RANDOM;
      pulse_period = 4;
      ready_percent = 25;
      run_random(60);
    end
    expect_tally(pairs_by_format[1] > 20 && pairs_by_format[2] > 20, "pairs in both units");
    expect_tally(lost_seen[LOST_SYNC_MARKER] > 0, "format change at a sync marker");
  endtask

  // MODE.delta written while records wait
  task automatic test_mode();
    step(2);

    // Delta coding off while A waits in the lane: B goes straight into the lane later
    mode_delta = 1;
    send_reference(hit_event(1, 24'h090000, 8'h01, 0));
    hit_log = "";
    ready_mode = READY_OFF;
    send(hit_event(2, 24'h090001, 8'h02, 0));
    step(6);
    mode_delta = 0;
    send(hit_event(3, 24'h090002, 8'h03, 0));
    send(hit_event(4, 24'h090003, 8'h04, 0));
    held_run(8);
    `NBK_CHECK(hit_log == "SSS", $sformatf("delta off with A waiting: packets '%s'", hit_log));

    // Delta coding on while a record taken without it waits in the lane
    hit_log = "";
    ready_mode = READY_OFF;
    send(hit_event(5, 24'h090004, 8'h05, 0));
    step(6);
    mode_delta = 1;
    send(hit_event(6, 24'h090005, 8'h06, 0));
    send(hit_event(7, 24'h090006, 8'h07, 0));
    held_run(8);
    `NBK_CHECK(hit_log == "SP", $sformatf("delta on with a record waiting: packets '%s'", hit_log));
    expect_tally(why_sole[WHY_DIRECT] > 0, "record taken without delta coding in the lane");

    // Delta coding off in the cycle A and B would pair: both came through the stage
    hit_log = "";
    ready_mode = READY_OFF;
    mode_off_at_pair = 1;
    send(hit_event(8, 24'h090007, 8'h08, 0));
    send(hit_event(9, 24'h090008, 8'h09, 0));
    send(hit_event(10, 24'h090009, 8'h0A, 0));
    held_run(8);
    `NBK_CHECK(hit_log == "PS", $sformatf("delta off as the pair forms: packets '%s'", hit_log));
    expect_tally(pairs_mode_off > 0, "pair formed with delta coding off");

    // Random writes of MODE.delta against random back-pressure
    stream_gap_max = 6;
    for (int round = 0; round < 40; round++) begin
      mode_delta = round % 2;
      ready_mode = (round % 4 < 2) ? READY_PULSES : READY_RANDOM;
      pulse_period = 5;
      ready_percent = 30;
      send_random(20);
      step($urandom_range(60, 5));
    end
    mode_delta = 1;
    settle();
  endtask

  // Back-pressure patterns with summaries, replies and error reports between the hits
  task automatic test_backpressure();
    mode_delta = 1;
    step(2);
    gap_percent = 30;
    reply_percent = 20;
    error_percent = 10;
    error_classes = 16'h9A4C;
    stream_gap_max = 12;
    stream_control_percent = 10;
    for (int round = 0; round < 10; round++) begin
      case (round % 5)
        0: ready_mode = READY_RANDOM;
        1: ready_mode = READY_HOLDS;
        2: ready_mode = READY_BLIPS;
        3: ready_mode = READY_PULSES;
        default: ready_mode = READY_RANDOM;
      endcase
      ready_percent = (round % 5 == 2) ? 10 : 45;
      pulse_period = 2 + round;
      run_random(120);
    end
    reply_percent = 0;
    error_percent = 0;
    expect_tally(replies_out > 20 && reports_out > 10, "replies and reports between hits");
    expect_tally(pairs > 50, "pairs");
    expect_tally(pairs_behind_other > 0, "pair formed while a reply or report left");
  endtask

  // Report limit while event packets wait, with FAILOVER held by neither rule
  task automatic test_reports();
    mode_delta = 1;
    step(2);

    // Counts saturate at FFFF behind a held output, and a reset makes the next report due at once
    error_classes = 16'h0010;
    error_percent = 1000;
    ready_mode = READY_OFF;
    send_random(4);
    step(20000);
    error_percent = 0;
    drain();
    expect_tally(reports_by_class[4] == 1, "saturated report");
    check_seen(make_packet(NBK_KIND_CTRL, {NBK_SUB_ERROR, 4'd4, error_first_seen, 16'hFFFF, 15'd0}),
               "report with a saturated count");
    error_classes = 16'h0010;
    error_percent = 1000;
    step(300);
    error_percent = 0;
    chip_reset();
    error_next = 16'h0010;
    step(5);
    expect_tally(reports_by_class[4] == 2, "first report after reset");

    // An event in the stage alone still counts as waiting
    step(REPORT_CYCLES + 10);
    error_at_take = 4;
    send(hit_event(12, 24'h0A0000, 8'h12, 0));
    step(10);
    expect_tally(reports_by_class[4] == 3 && held_by_stage > 0, "report held by a record in the stage");

    // A slow output: reports wait for 32 event packets after the hold-off
    error_classes = 16'h1008;
    error_percent = 100;
    ready_mode = READY_PULSES;
    pulse_period = 150;
    send_random(250);
    step(20000);
    expect_tally(held_by_events > 0, "report held by waiting events");

    error_percent = 200;
    error_classes = 16'h1208;
    stream_gap_max = 5;
    stream_control_percent = 5;
    ready_mode = READY_RANDOM;
    ready_percent = 20;
    run_random(900);
    ready_mode = READY_ON;
    step(9000);
    error_percent = 0;
    expect_tally(reports_by_class[3] > 3 && reports_by_class[12] > 3, "reports while events wait");
    expect_tally(reports_by_class[FAILOVER] > 20, "FAILOVER reports");
    expect_tally(held_by_cycles > 0, "report held by the hold-off");
  endtask

  // Release 1.0 packets with delta coding off
  task automatic test_release1();
    mode_delta = 0;
    step(2);
    gap_percent = 20;
    reply_percent = 10;
    error_percent = 5;
    error_classes = 16'h0813;
    stream_gap_max = 3;
    for (int round = 0; round < 6; round++) begin
      ready_mode = (round % 2) ? READY_HOLDS : READY_RANDOM;
      ready_percent = 40;
      stream_fine = round >= 3;
      run_random(150);
    end
    `NBK_CHECK_EQ(pairs, 0, "pair packets with delta coding off");
    expect_tally(singles > 500, "hit packets");
  endtask

  // Long random run with delta coding on
  task automatic test_random();
    bit mode_writes = $test$plusargs("mode_writes");
    mode_delta = 1;
    step(2);
    if (mode_writes) mode_flip_percent = 5;
    gap_percent = 15;
    reply_percent = 5;
    error_percent = 3;
    error_classes = 16'hFFFF;
    cut_percent = 3;
    for (int round = 0; round < 16; round++) begin
      ready_mode = ready_mode_t'(round % 5);
      ready_percent = 20 + 10 * (round % 5);
      pulse_period = 2 + (round % 7);
      stream_gap_max = (round % 3 == 0) ? 60 : 8;
      stream_tag_percent = 10 * (round % 3);
      stream_control_percent = 2 + round % 4;
      run_random(250);
    end
    cut_percent = 0;
    reply_percent = 0;
    error_percent = 0;
    mode_flip_percent = 0;
    mode_delta = 1;
    expect_tally(pairs > 300, "pairs");
    if (mode_writes) expect_tally(why_sole[WHY_DIRECT] > 0 && pairs_mode_off > 0, "MODE.delta writes");
  endtask

  // Times that wrap past the 26 bits of a time in quarter ticks are smaller, so never paired
  task automatic test_time_wrap();
    mode_delta = 1;
    step(2);
    held_pair(hit_event(1, 24'hFFFFF0, 8'h11, 0), hit_event(2, 24'hFFFFFF, 8'h22, 0),
              hit_event(3, 24'h000001, 8'h33, 0), "SSS", "B past the wrap in ticks");
    held_pair(hit_event(1, 24'hFFFFFE, 8'h11, 0, 1, 2'd0), hit_event(2, 24'hFFFFFF, 8'h22, 0, 1, 2'd3),
              hit_event(3, 24'h000000, 8'h33, 0, 1, 2'd0), "SSS", "B past the wrap in quarter ticks");
    held_pair(hit_event(1, 24'hFFFFFF, 8'h11, 0, 1, 2'd3), hit_event(2, 24'h000000, 8'h22, 0, 1, 2'd0),
              hit_event(3, 24'h000000, 8'h33, 0, 1, 2'd1), "SSS", "A past the wrap in quarter ticks");
    expect_tally(why_sole[WHY_SMALLER_A] > 0 && why_sole[WHY_SMALLER_B] > 0, "time past the wrap");
  endtask

  task automatic run_test(input string name);
    case (name)
      "example": test_example();
      "deltas": test_deltas();
      "sample_index": test_sample_index();
      "held": test_held();
      "bound": test_bound();
      "cuts": test_cuts();
      "fine": test_fine();
      "mode": test_mode();
      "backpressure": test_backpressure();
      "reports": test_reports();
      "release1": test_release1();
      "random": test_random();
      "time_wrap": test_time_wrap();
      default: `NBK_ERROR($sformatf("unknown test %s", name));
    endcase
  endtask
