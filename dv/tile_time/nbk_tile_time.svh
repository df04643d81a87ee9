// Tile time tests: counter wrap, time markers and SYNC_BASE, included in the tile testbench module

localparam logic [31:0] BLOCK = 32'h0100_0000;

// SYNC_BASE by broadcast, every chip's reply received
task automatic write_sync_base(logic [31:0] value);
  /*verilator no_inline_task*/
  bit replied [CHIPS];
  int open = CHIPS;
  longint started = now_edge();
  foreach (replied[k]) replied[k] = 0;
  reject_stray_replies("SYNC_BASE broadcast");
  u_ctl.send_packet(NBK_KIND_CTRL, make_command(NBK_CHIP_ID_BROADCAST, 1, NBK_REG_SYNC_BASE, value));
  commands_sent += CHIPS;
  while (open > 0 && now_edge() - started < 30000) begin
    @(posedge clk);
    while (replies.size() > 0) begin
      automatic rx_packet_t p = replies.pop_front();
      automatic int k = model.index_of_id(p.bits[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO]);
      if (k < 0 || replied[k] || p.bits[NBK_REPLY_ADDR_HI:NBK_REPLY_ADDR_LO] != NBK_REG_SYNC_BASE) begin
        fail($sformatf("SYNC_BASE broadcast: unexpected reply %s", packet_str(p.kind, p.bits)));
        continue;
      end
      check(!p.bits[NBK_REPLY_ERROR] && p.bits[NBK_REPLY_DATA_HI:NBK_REPLY_DATA_LO] == value,
            $sformatf("SYNC_BASE broadcast: chip %0d replied %s, written %08h", k,
                      packet_str(p.kind, p.bits), value));
      replied[k] = 1;
      open--;
    end
  end
  foreach (replied[k]) begin
    check(replied[k], $sformatf("SYNC_BASE broadcast: no reply from chip %0d", k));
    model.note_write(k, NBK_REG_SYNC_BASE, value);
  end
endtask

// Sync that loads SYNC_BASE + the controller's count since the SYNC's commit
task automatic sync_from_base(logic [31:0] base);
  /*verilator no_inline_task*/
  write_sync_base(base);
  sync_tile();
endtask

task automatic check_time_reads(string what);
  /*verilator no_inline_task*/
  command_t commands [$];
  add_time_reads(commands);
  run_batch(commands);
  check_times(what, commands);
endtask

function automatic logic [31:0] time_at(longint when);
  bit known;
  int epoch;
  return model.tile_time(ROOT, when, known, epoch);
endfunction

// Every enabled chip, every listed channel: one pulse at cycle `when`
task automatic pulses_at(longint when, int channels [$]);
  /*verilator no_inline_task*/
  for (int k = 0; k < CHIPS; k++)
    foreach (channels[i]) disc_pulse(k, (channels[i] + 7 * k) % NCH, when, random_offset());
endtask

// First cycle n >= at at which trigger_with_root_age commits, and its moment
function automatic longint exact_age_moment(longint at, int latency);
  longint n = at + longint'((NBK_CLOCKS_PER_CHAR / 2 -
                             ((at - 3) % NBK_CLOCKS_PER_CHAR) + NBK_CLOCKS_PER_CHAR) %
                            NBK_CLOCKS_PER_CHAR);
  return n + NBK_CLOCKS_PER_CHAR / 2 - longint'(latency - model.root_delay);
endfunction

// -------------------------------------------------------------------
// Counter wrap inside trigger windows
// -------------------------------------------------------------------

task automatic wrap_phase(int readout, logic [6:0] first_id, int latency);
  /*verilator no_inline_task*/
  string what = (readout == NBK_READOUT_TRIGGERED) ? "wrap, triggered" : "wrap, combined";
  int pre = int'(model.regs[ROOT][NBK_REG_PRE][12:0]);
  int post = int'(model.regs[ROOT][NBK_REG_POST][15:0]);
  longint wrap;
  longint first;
  longint second;
  longint moment;

  set_mode_all(32'(readout) | SOURCE_SELF);
  model.start_window();

  // The tile time wraps 12,000 cycles after the new time base is trusted
  sync_from_base(-32'(model.sync_guard + 12000));
  check_time_reads(what);
  wrap = cycle_of(32'h0);
  check(wrap > now_edge() + 3000, $sformatf("%s: wrap at cycle %0d is too close", what, wrap));

  // The first window straddles the wrap, the second trigger's age at the root
  // is exactly L, with its moment before the wrap and its arrival after it
  first = wrap - 20;
  second = exact_age_moment(wrap - 400 + latency - 20, latency);
  check(time_at(first - pre) > time_at(first + post),
        $sformatf("%s: window %08h..%08h does not straddle the wrap", what, time_at(first - pre),
                  time_at(first + post)));
  check(time_at(second) > time_at(second + latency),
        $sformatf("%s: trigger at %08h arrives at %08h, same side of the wrap", what,
                  time_at(second), time_at(second + latency)));

  pulses_at(wrap - 1500, '{1, 33});
  pulses_at(first - pre - 1, '{2});
  pulses_at(first - pre, '{10});
  pulses_at(wrap - 1, '{11, 40});
  pulses_at(wrap, '{12, 41});
  pulses_at(wrap + 1, '{13, 59});
  pulses_at(first + post, '{20});
  pulses_at(first + post + 1, '{21});
  pulses_at(second - pre - 1, '{24});
  pulses_at(second - pre, '{25});
  pulses_at(second, '{26, 50});
  pulses_at(second + post, '{27});
  pulses_at(second + post + 1, '{28});
  pulses_at(wrap + 1500, '{3, 35});

  trigger_at(first_id, first, 20);
  trigger_with_root_age(first_id + 7'd1, wrap - 400 + latency - 20, latency, moment);
  check(moment == second,
        $sformatf("%s: exact-age trigger moment %0d, the test placed its hits for %0d", what,
                  moment, second));
  while (now_edge() < wrap + 2000) @(posedge clk);
  check_window(what, latency);
  check_marker_position(what, 32'h0);
  check(model.trig_accepted[ROOT] == 2 * (readout == NBK_READOUT_TRIGGERED ? 1 : 2),
        $sformatf("%s: the model accepts %0d triggers at the root, the test needs both",
                  what, model.trig_accepted[ROOT]));
endtask

// -------------------------------------------------------------------
// A sync while hits wait in the channel FIFOs
// -------------------------------------------------------------------

// The first sync gives the tile a known time. The edges come just before the
// second SYNC's commit, so every stamp is in the old time base. The root
// loads a sync 200 to 400 cycles after its commit, and the default horizon
// would release the hits before that, so we raise it for this phase.
task automatic sync_waiting_hits_phase(int latency);
  /*verilator no_inline_task*/
  string what = "sync with waiting hits";
  longint edges;
  set_mode_all(32'(NBK_READOUT_STREAM) | SOURCE_SELF);
  write_all(NBK_REG_HORIZON, 32'd1000);
  model.start_window();
  sync_tile();
  edges = now_edge() + 100;
  pulses_at(edges - 40, '{14, 52});
  pulses_at(edges, '{15, 31, 53});
  while (now_edge() < edges + 2) @(posedge clk);
  sync_tile();
  check_window(what, latency);
  for (int k = 0; k < CHIPS; k++)
    check(hits_in_stream(k) >= 5, $sformatf("%s: chip %0d sent %0d hits, expected 5", what, k,
                                            hits_in_stream(k)));

  // A lower horizon takes effect after the old one has passed
  write_all(NBK_REG_HORIZON, 32'd256);
  wait_cycles(2000);
endtask

task automatic test_time_wrap();
  /*verilator no_inline_task*/
  int latency = 2048;
  model.root_delay = line_cycles[LINE_CTL_DOWN] + 1;
  write_all(NBK_REG_LATENCY, 32'(latency));
  sync_waiting_hits_phase(latency);
  wrap_phase(NBK_READOUT_TRIGGERED, 7'd1, latency);
  wrap_phase(NBK_READOUT_COMBINED, 7'd3, latency);
  expect_trigger_counters("wrap");
endtask

// -------------------------------------------------------------------
// Time markers next to hits of equal stamp, and markers at a sync load
// -------------------------------------------------------------------

// The marker of `multiple` in every chip's stream: after its hits stamped one
// tick before it, before those stamped on it and after it
function automatic void check_marker_position(string what, logic [31:0] multiple);
  for (int k = 0; k < CHIPS; k++) begin
    automatic int marker = -1;
    automatic int earlier = 0;
    automatic int later = 0;
    foreach (model.seen[k][i]) begin
      automatic record_t r = model.seen[k][i];
      automatic logic [23:0] stamp = r.bits[NBK_HIT_STAMP_HI:NBK_HIT_STAMP_LO];
      if (model.is_time_marker(r) && r.bits[NBK_TMK_HIGH_HI:NBK_TMK_HIGH_LO] == multiple[31:24])
        marker = i;
      if (r.kind == NBK_KIND_CTRL) continue;
      if (stamp == 24'hFF_FFFF) begin
        earlier++;
        check(marker < 0, $sformatf("%s: chip %0d hit one tick before the marker after it: %s",
                                    what, k, packet_str(r.kind, r.bits)));
      end
      if (stamp == 24'h00_0000 || stamp == 24'h00_0001) begin
        later++;
        check(marker >= 0, $sformatf("%s: chip %0d hit at or after the marker before it: %s",
                                     what, k, packet_str(r.kind, r.bits)));
      end
    end
    check(marker >= 0 && earlier > 0 && later > 0,
          $sformatf("%s: chip %0d marker %0s, %0d hits before it and %0d on or after it", what, k,
                    marker >= 0 ? "seen" : "not seen", earlier, later));
  end
endfunction

// Stamps k x 2^24 - 1, k x 2^24 and k x 2^24 + 1 on several channels of every chip
task automatic marker_phase(int readout, logic [31:0] multiple, logic [6:0] id, int latency);
  /*verilator no_inline_task*/
  string what = $sformatf("marker %08h, %s", multiple,
                          readout == NBK_READOUT_STREAM ? "streaming" : "combined");
  longint at;
  set_mode_all(32'(readout) | SOURCE_SELF);
  model.start_window();

  // The multiple comes 4,000 cycles after the new time base is trusted
  sync_from_base(multiple - 32'(model.sync_guard + 4000));
  at = cycle_of(multiple);
  pulses_at(at - 300, '{6, 45});
  pulses_at(at - 1, '{2, 20, 46});
  pulses_at(at, '{3, 4, 21, 44, 62});
  pulses_at(at + 1, '{5, 30, 50});
  pulses_at(at + 300, '{7, 60});
  if (readout != NBK_READOUT_STREAM) trigger_at(id, at, 20);
  while (now_edge() < at + 1000) @(posedge clk);
  check_window(what, latency);
  check_marker_position(what, multiple);
endtask

// The load edge is not fixed cycle by cycle, so the root's is found first by
// syncs that jump back from inside the block of `multiple` (M) to just around
// its start. A load at M - 1 gives the markers M - 1 and M, a load on M only
// M, and a later one none.
task automatic exact_landing(logic [31:0] multiple, int latency);
  /*verilator no_inline_task*/
  int lowest = model.root_delay + 203;
  int highest = 404;
  int found = -1;
  set_mode_all(32'(NBK_READOUT_STREAM) | SOURCE_SELF);
  model.start_window();
  sync_from_base(multiple + 32'h0010_0000);
  check_window("landing: into the block", latency);

  while (found < 0 && lowest <= highest) begin
    automatic int guess = (lowest + highest) / 2;
    automatic int markers = 0;
    automatic logic [7:0] high;
    wait_cycles(1000);
    model.start_window();
    sync_from_base(multiple - 32'(guess));
    drain(2000);
    foreach (model.seen[ROOT][i])
      if (model.is_time_marker(model.seen[ROOT][i])) begin
        markers++;
        high = model.seen[ROOT][i].bits[NBK_TMK_HIGH_HI:NBK_TMK_HIGH_LO];
      end
    $display("landing: SYNC_BASE %08h, root sent %0d time markers", multiple - 32'(guess), markers);
    if (markers == 0) begin
      model.load_offset[ROOT] = guess + 1;
      lowest = guess + 1;
    end else if (markers == 1 && high == multiple[31:24]) begin
      model.load_offset[ROOT] = guess;
      found = guess;
    end else begin
      model.load_offset[ROOT] = guess - 1;
      highest = guess - 1;
    end
    check_window($sformatf("landing: SYNC_BASE %08h", multiple - 32'(guess)), latency);
  end
  check(found >= 0,
        $sformatf("landing: no SYNC_BASE loaded the root exactly on %08h (load %0d to %0d cycles after the commit)",
                  multiple, model.root_delay + 203, 404));
  if (found >= 0) begin
    // Once more with the measured edge, checked by the model alone
    wait_cycles(1000);
    model.start_window();
    sync_from_base(multiple - 32'(found));
    check_window("landing: exactly on the multiple", latency);
  end
  model.load_offset.delete();
endtask

task automatic test_time_marker();
  /*verilator no_inline_task*/
  int latency = 2048;
  logic [31:0] multiple = {8'($urandom_range(2, 250)), 24'h0};
  model.root_delay = line_cycles[LINE_CTL_DOWN] + 1;
  write_all(NBK_REG_LATENCY, 32'(latency));
  marker_phase(NBK_READOUT_STREAM, multiple, 7'd0, latency);
  marker_phase(NBK_READOUT_COMBINED, multiple + BLOCK, 7'd1, latency);
  check_time_reads("marker");
  exact_landing(multiple + 2 * BLOCK, latency);
  expect_trigger_counters("marker");
endtask

// -------------------------------------------------------------------
// One place that starts every test of this file
// -------------------------------------------------------------------

string time_request = "";
bit time_finished = 0;

task automatic run_time_test(string name);
  /*verilator no_inline_task*/
  if (name != "tile_time_wrap" && name != "tile_time_marker") begin
    fail($sformatf("unknown test %s", name));
    return;
  end
  time_request = name;
  while (!time_finished) @(posedge clk);
endtask

initial begin
  while (time_request == "") @(posedge clk);
  bring_up();
  if (time_request == "tile_time_wrap") test_time_wrap();
  else test_time_marker();
  time_finished = 1;
end
