// Error events of every channel in one cycle, included in the tile testbench module

localparam int ERRORS_LATENCY = 2048;
localparam int FILL_SPACING = 20;
localparam int QUICK_CONVERSION = 3;
localparam int FAULT_TIMEOUT = 16;
localparam int SLOW_CONVERSION = 24;
localparam logic [63:0] EVERY_CHANNEL = (NCH >= 64) ? '1 : (64'h1 << NCH) - 64'h1;

// adc_done on a channel that the test keeps idle, counted by the model
task automatic late_done_pulse(int k, int channel, longint when);
  /*verilator no_inline_task*/
  late_done_requests[k].push_back(int'(when * 64 + longint'(channel)));
  model.note_late_done(k, channel, when);
endtask

task automatic set_conversion_cycles(int cycles);
  /*verilator no_inline_task*/
  for (int k = 0; k < CHIPS; k++) begin
    adc_min_cycles[k] = cycles;
    adc_max_cycles[k] = cycles;
  end
endtask

// Every report of one class must sum to the model's count, which check_window
// has compared. Here the model must also count `cycles` events per channel,
// and one report must carry more than one cycle's events, or the stimulus
// did not reach the case. Every cycle with events has one on every channel,
// so each report names channel 0, the lowest of its first cycle.
function automatic void check_cycle_counts(string what, int class_id, int cycles);
  for (int k = 0; k < CHIPS; k++) begin
    int reports = 0;
    int largest = 0;
    int total = 0;
    foreach (model.seen_errors[k][i]) begin
      automatic logic [63:0] p = model.seen_errors[k][i].bits;
      automatic int count = int'(p[NBK_ERR_COUNT_HI:NBK_ERR_COUNT_LO]);
      if (p[NBK_ERR_CLASS_HI:NBK_ERR_CLASS_LO] != 4'(class_id)) continue;
      reports++;
      total += count;
      check(p[NBK_ERR_SOURCE_HI:NBK_ERR_SOURCE_LO] == '0,
            $sformatf("%s: chip %0d class %0d report names source %0d, expected channel 0", what,
                      k, class_id, p[NBK_ERR_SOURCE_HI:NBK_ERR_SOURCE_LO]));
      if (count > largest) largest = count;
    end
    $display("%s: chip %0d class %0d: %0d reports count %0d events, the largest %0d, the model %0d",
             what, k, class_id, reports, total, largest, model.error_events[k][class_id]);
    check(model.error_events[k][class_id] == cycles * NCH,
          $sformatf("%s: chip %0d class %0d: the model counts %0d events, the stimulus makes %0d",
                    what, k, class_id, model.error_events[k][class_id], cycles * NCH));
    if (cycles > 1)
      check(largest > NCH,
            $sformatf("%s: chip %0d class %0d: no report carries more than one cycle of %0d events",
                      what, k, class_id, NCH));
  end
endfunction

// Two counters of every channel of every chip against the model
task automatic check_every_channel(logic [7:0] first, logic [7:0] second, string what);
  /*verilator no_inline_task*/
  command_t commands [$];
  foreach (bfs_order[i])
    for (int c = 0; c < NCH; c++) begin
      commands.push_back(make_cmd(bfs_order[i], 1, NBK_REG_CH_SELECT, 32'(c)));
      commands.push_back(make_cmd(bfs_order[i], 0, first, 0));
      commands.push_back(make_cmd(bfs_order[i], 0, second, 0));
    end
  run_batch(commands);
  for (int i = 0; i < commands.size(); i += 3) begin
    automatic int k = commands[i].k;
    automatic int c = int'(commands[i].data);
    for (int j = 1; j <= 2; j++) begin
      automatic logic [7:0] addr = commands[i + j].addr;
      automatic int expected = (addr == NBK_REG_CH_HITS) ? model.ch_hits[k][c] :
                               (addr == NBK_REG_CH_DROPS) ? model.ch_drops[k][c] :
                               (addr == NBK_REG_CH_TIMEOUTS) ? model.ch_timeouts[k][c] :
                               model.ch_late_done[k][c];
      check(commands[i + j].ok && commands[i + j].value == 32'(expected),
            $sformatf("%s: chip %0d channel %0d register %02h reads %0d, the model counts %0d",
                      what, k, c, addr, commands[i + j].value, expected));
    end
  end
endtask

// -------------------------------------------------------------------
// Late answers and a common converter fault
// -------------------------------------------------------------------

// Three cycles of adc_done on every channel with nothing converting, 400
// cycles apart, so that the first report leaves between the first two and
// the next one must carry the other two. Then a converter slower than
// CONV_TIMEOUT makes every channel of a cross trigger abort in one cycle
// and answer late in one cycle, still inside the same report gap. The
// model's cross trigger starts every enabled channel of the 64, so only the
// chip's own channels are enabled.
task automatic test_errors_late_done();
  /*verilator no_inline_task*/
  string what = "late answers";
  longint base;
  longint fault;

  write_all(NBK_REG_LATENCY, 32'(ERRORS_LATENCY));
  write_all(NBK_REG_CONV_TIMEOUT, 32'(FAULT_TIMEOUT));
  enable_channels(EVERY_CHANNEL);
  set_mode_all(32'(NBK_READOUT_TRIGGERED) | SOURCE_CROSS);
  model.start_window();
  sync_tile();

  base = now_edge() + 200;
  for (int burst = 0; burst < 3; burst++)
    for (int k = 0; k < CHIPS; k++)
      for (int c = 0; c < NCH; c++) late_done_pulse(k, c, base + 400 * burst);
  while (now_edge() < base + 1000) @(posedge clk);

  // Every conversion aborted
  set_conversion_cycles(SLOW_CONVERSION);
  fault = now_edge() + 100;
  for (int k = 0; k < CHIPS; k++) disc_pulse(k, 0, fault, random_offset());
  while (now_edge() < fault + 200) @(posedge clk);
  set_conversion_cycles(QUICK_CONVERSION);

  check_window(what, ERRORS_LATENCY);
  check_cycle_counts(what, NBK_ERR_LATE_DONE, 4);
  check_cycle_counts(what, NBK_ERR_CONV_TIMEOUT, 1);
  for (int k = 0; k < CHIPS; k++)
    check(late_done_requests[k].size() == 0,
          $sformatf("%s: chip %0d: %0d adc_done requests not driven", what, k,
                    late_done_requests[k].size()));
  check_every_channel(NBK_REG_CH_LATE_DONE, NBK_REG_CH_TIMEOUTS, what);
endtask

// -------------------------------------------------------------------
// Hits dropped at full channel FIFOs
// -------------------------------------------------------------------

// Seven cross triggers 20 cycles apart start every channel, and every
// conversion takes 3 cycles, so every channel completes its hits in the same
// cycles. The first four fill the FIFOs, which hold them until HORIZON has
// passed, and each of the last three drops one hit on every channel in one
// cycle. The first report may leave at once and the second must carry the
// rest. A trigger whose window holds only the drop runs counts them in its
// summary. Only the chip's own channels are enabled, as for the late answers.
task automatic test_errors_channel_drop();
  /*verilator no_inline_task*/
  string what = "drops in one cycle";
  int firings = NBK_CHANNEL_FIFO_DEPTH + 3;
  longint base;

  set_conversion_cycles(QUICK_CONVERSION);
  write_all(NBK_REG_LATENCY, 32'(ERRORS_LATENCY));
  enable_channels(EVERY_CHANNEL);
  set_mode_all(32'(NBK_READOUT_TRIGGERED) | SOURCE_CROSS);
  model.start_window();
  sync_tile();

  base = now_edge() + 200;
  for (int firing = 0; firing < firings; firing++)
    for (int k = 0; k < CHIPS; k++)
      disc_pulse(k, firing % NCH, base + FILL_SPACING * firing, random_offset());
  trigger_at(7'd1, base + FILL_SPACING * (firings + 1), 20);
  while (now_edge() < base + 600) @(posedge clk);

  check_window(what, ERRORS_LATENCY);
  check_cycle_counts(what, NBK_ERR_CHANNEL_DROP, firings - NBK_CHANNEL_FIFO_DEPTH);
  check_every_channel(NBK_REG_CH_HITS, NBK_REG_CH_DROPS, what);
  expect_trigger_counters(what);
endtask

// -------------------------------------------------------------------
// One place that starts every test of this file
// -------------------------------------------------------------------

string errors_request = "";
bit errors_finished = 0;

task automatic run_errors_test(string name);
  /*verilator no_inline_task*/
  errors_request = name;
  while (!errors_finished) @(posedge clk);
endtask

initial begin
  while (errors_request == "") @(posedge clk);
  bring_up();
  case (errors_request)
    "tile_errors_late_done", "tile_errors_late_done_8": test_errors_late_done();
    "tile_errors_channel_drop", "tile_errors_channel_drop_8": test_errors_channel_drop();
    default: fail($sformatf("unknown test %s", errors_request));
  endcase
  errors_finished = 1;
end
