// Periodic forced trigger tile tests, included in the tile testbench module

localparam logic [31:0] PERIODIC_ON = 32'(NBK_READOUT_STREAM) | SOURCE_PERIODIC;
localparam logic [31:0] PERIODIC_OFF = 32'(NBK_READOUT_STREAM) | SOURCE_SELF;

// Cycles from sending a batch to the execution of its first command on the root
int command_lead = -1;

function automatic logic [31:0] root_time(longint when);
  bit known;
  int epoch;
  logic [31:0] t = model.tile_time(ROOT, when, known, epoch);
  check(known, $sformatf("periodic: no known tile time on the root at cycle %0d", when));
  return t;
endfunction

// First cycle from `from` on whose tile time is a multiple of a power of two
function automatic longint next_multiple(longint from, longint period);
  return from + (period - longint'(root_time(from)) % period) % period;
endfunction

// A PERIOD or MODE write on the root between two TIME reads, which must both
// be executed within cycles lo to hi. The write then runs strictly after lo
// and before hi. The batch is sent so that the first read lands just after lo.
task automatic write_between(logic [7:0] addr, logic [31:0] data, longint lo, longint hi,
                             string what);
  /*verilator no_inline_task*/
  command_t commands [$];
  longint opened;
  longint closed;
  bit known_first;
  bit known_last;
  if (command_lead >= 0)
    while (now_edge() < lo + 64 - command_lead) @(posedge clk);
  commands.push_back(make_cmd(ROOT, 0, NBK_REG_TIME, 0));
  commands.push_back(make_cmd(ROOT, 1, addr, data));
  commands.push_back(make_cmd(ROOT, 0, NBK_REG_TIME, 0));
  run_commands(commands);
  foreach (commands[i])
    check(commands[i].ok && !commands[i].error,
          $sformatf("%s: command %0d of the timed write failed", what, i));
  check((commands[1].value & reg_mask(addr)) == (data & reg_mask(addr)),
        $sformatf("%s: write %02h = %08h replied %08h", what, addr, data, commands[1].value));
  opened = model.cycle_of_time(ROOT, commands[0].value, commands[0].reply_when, known_first);
  closed = model.cycle_of_time(ROOT, commands[2].value, commands[2].reply_when, known_last);
  check(known_first && known_last && opened >= lo && closed <= hi,
        $sformatf("%s: write %02h executed between cycles %0d and %0d, needed within %0d to %0d",
                  what, addr, opened, closed, lo, hi));
  command_lead = int'(opened - commands[0].sent_when);
  $display("%s: %02h = %0d executed in cycles %0d to %0d, placed within %0d to %0d", what, addr,
           data, opened + 1, closed - 1, lo, hi);
  if (addr == NBK_REG_PERIOD) model.note_period(ROOT, data, opened + 1, closed - 1);
  else model.note_mode(ROOT, data, opened + 1, closed - 1);
endtask

// Firing cycles in the lists, each against the other
function automatic void compare_firings(longint expected [$], longint seen [$], string source);
  int i = 0;
  int j = 0;
  while (i < expected.size() || j < seen.size()) begin
    if (j >= seen.size() || (i < expected.size() && expected[i] < seen[j])) begin
      fail($sformatf("periodic: %s has no firing at cycle %0d (tile time %0d)", source,
                     expected[i], root_time(expected[i])));
      i++;
    end else if (i >= expected.size() || seen[j] < expected[i]) begin
      fail($sformatf("periodic: %s has a firing at cycle %0d (tile time %0d) that the rule does not give",
                     source, seen[j], root_time(seen[j])));
      j++;
    end else begin
      i++;
      j++;
    end
  end
endfunction

// Our firings against the model's and against the converter's adc_start edges
function automatic void check_firings(longint expected [$]);
  longint predicted [$];
  longint started [$];
  model.periodic_firings(ROOT, model.window_start, now_edge(), predicted);
  foreach (conversions[ROOT][i])
    if (conversions[ROOT][i].channel == NCH - 1)
      started.push_back(conversions[ROOT][i].start_when - 1);
  started.sort();
  $display("periodic: %0d firings expected, the model predicts %0d, the converter saw %0d starts",
           expected.size(), predicted.size(), started.size());
  compare_firings(expected, predicted, "the model");
  compare_firings(expected, started, "the root's adc_start");
endfunction

// Our own reset, released at a falling edge of clk, so that the first cycle
// out of reset is known and with it every tile time before the first sync
task automatic periodic_bring_up();
  /*verilator no_inline_task*/
  longint release_edge;
  build_tree();
  list_links();
  foreach (link_a[i]) set_line_pair(i, $urandom_range(0, 12), random_phase());
  for (int k = 0; k < CHIPS; k++) begin
    chip_rst_n[k] = 1'b1;
    model.depth[k] = depth[k];
  end
  model.sync_guard = 500 + 480 * (depth_max() + 1);
  rst_n = 1'b0;
  wait_cycles(20);
  @(negedge clk);
  rst_n = 1'b1;
  release_edge = now_edge() + 2;
  for (int k = 0; k < CHIPS; k++) model.note_release(k, release_edge);
  u_ctl.send_flow_state();
  wait_cycles(1000);
  bootstrap();
  probe_all();
  check_time_registers("periodic, after the bootstrap");
endtask

// Writes of PERIOD between firings, in the count from reset and across two
// syncs. Only the root has its source on and one channel enabled, so each
// firing makes one hit. Every firing cycle is worked out here from the rule
// as each write is placed, and compared at the end with the model's firings
// and the root's adc_start edges. The model checks each forced hit's stamp.
task automatic test_periodic_new_period();
  /*verilator no_inline_task*/
  longint expected [$];
  longint at;
  longint step;
  longint lo;
  longint hi;
  longint load;
  int first;
  int offset;
  bit found = 0;

  periodic_bring_up();
  write_reg(ROOT, NBK_REG_CH_ENABLE_LO, PERIODIC_CHANNEL[31:0]);
  write_reg(ROOT, NBK_REG_CH_ENABLE_HI, PERIODIC_CHANNEL[63:32]);
  write_all(NBK_REG_SYNC_BASE, 32'h0020_0000);
  write_between(NBK_REG_PERIOD, 32'd2048, now_edge(), now_edge() + 20000, "PERIOD 2048");
  model.start_window();

  // 2048 fires on every multiple, and 2501 written after a firing waits for the next one
  at = next_multiple(now_edge() + 1, 2048);
  write_between(NBK_REG_MODE, PERIODIC_ON, at, at + 2048, "source on");
  expected.push_back(at + 2048);
  expected.push_back(at + 4096);
  at += 4096;
  write_between(NBK_REG_PERIOD, 32'd2501, at, at + 2048, "PERIOD 2048 to 2501");
  expected.push_back(at + 2048);
  expected.push_back(at + 2048 + 2501);
  expected.push_back(at + 2048 + 2 * 2501);
  at += 2048 + 2 * 2501;

  // 2501 to 1024 takes effect at once, ahead of the firing 2501 on
  step = next_multiple(at + 1, 1024);
  check(step + 1024 < at + 2501, "periodic: the second multiple of 1024 comes after the firing of 2501");
  write_between(NBK_REG_PERIOD, 32'd1024, step, step + 1024, "PERIOD 2501 to 1024");
  expected.push_back(step + 1024);
  expected.push_back(step + 2048);
  at = step + 2048;

  // 1024 to 1001 after the next multiple, then 1001 to 2501 after the next firing
  write_between(NBK_REG_PERIOD, 32'd1001, at, at + 1024, "PERIOD 1024 to 1001");
  expected.push_back(at + 1024);
  expected.push_back(at + 1024 + 1001);
  at += 1024 + 1001;
  write_between(NBK_REG_PERIOD, 32'd2501, at, at + 1001, "PERIOD 1001 to 2501");
  expected.push_back(at + 1001);
  expected.push_back(at + 1001 + 2501);
  at += 1001 + 2501;

  // A sync just after a firing of 2501 restarts the count from its load,
  // before the count from reset fires again. Its load edge is unknown to the
  // model until the first firing after it, which fixes the edge because 2501
  // is wider than the load range.
  while (now_edge() <= at) @(posedge clk);
  sync_tile();
  first = model.syncs.size() - 1;
  model.load_range(ROOT, first, lo, hi);
  check(hi < at + 2501 && 2501 > hi - lo,
        $sformatf("periodic: first sync may load from %0d to %0d, the count from reset fires at %0d",
                  lo, hi, at + 2501));
  while (!found && now_edge() < hi + 2501 + 2000) begin
    wait_cycles(50);
    found = model.infer_load_edge(ROOT, first, lo, hi, now_edge());
  end
  check(found, "periodic: no forced hit after the first sync gave its load edge");
  if (!found) return;
  load = model.load_edges[first * MAX_CHIPS + ROOT];
  offset = int'(load - model.syncs[first].commit);
  model.load_offset[ROOT] = offset;
  expected.push_back(load + 2501);
  expected.push_back(load + 2 * 2501);
  at = load + 2 * 2501;

  // 2501 to 1777 and a sync whose load comes before the next firing of 2501,
  // on the edge measured at the first sync
  write_between(NBK_REG_PERIOD, 32'd1777, at, at + 2501, "PERIOD 2501 to 1777, then a sync");
  sync_tile();
  load = model.syncs[model.syncs.size() - 1].commit + offset;
  check(load < at + 2501,
        $sformatf("periodic: second sync loads at cycle %0d, after the firing of 2501 at %0d", load,
                  at + 2501));
  expected.push_back(load + 1777);
  expected.push_back(load + 2 * 1777);
  at = load + 2 * 1777;
  write_between(NBK_REG_MODE, PERIODIC_OFF, at, at + 1777, "source off");

  check_window("periodic, new PERIOD", int'(model.regs[ROOT][NBK_REG_LATENCY]));
  check_firings(expected);
endtask

task automatic run_periodic_test(string name);
  /*verilator no_inline_task*/
  case (name)
    "tile_periodic_new_period": test_periodic_new_period();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
