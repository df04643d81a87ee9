// Full hit buffer, buffer runs and stale epochs, included in the tile testbench module

// With L at its largest, nothing in the buffer is decidable for L + PRE + G
// ticks after its stamp, so a burst that ends well inside that time fills
// the buffer before the matcher takes a record
localparam int BUFFER_LATENCY = 8192;
localparam int BUFFER_POST = 300;
localparam int BUFFER_CHIP = 0;

task automatic expect_buffer_counters(int k, string what);
  /*verilator no_inline_task*/
  expected_reg_t list [$];
  list.push_back('{k, NBK_REG_BUF_DROPS, 32'(model.buf_drops[k])});
  list.push_back('{k, NBK_REG_STALE, 32'(model.stale_records[k])});
  list.push_back('{k, NBK_REG_TRIG_ACCEPTED, 32'(model.trig_accepted[k])});
  list.push_back('{k, NBK_REG_TRIG_LATE, 32'(model.trig_late[k])});
  list.push_back('{k, NBK_REG_TRIG_BUSY, 32'(model.trig_busy[k])});
  list.push_back('{k, NBK_REG_TRIG_MISSED, 32'(model.trig_missed[k])});
  expect_regs(list, what);
endtask

function automatic int hits_in_stream(int k);
  int n = 0;
  foreach (model.seen[k][i]) if (model.seen[k][i].kind != NBK_KIND_CTRL) n++;
  return n;
endfunction

// -------------------------------------------------------------------
// A burst into a full buffer with triggers in flight
// -------------------------------------------------------------------

// Every channel in turn, one hit every 2 cycles, so every channel has a hit
// every 128 cycles and its FIFO never holds more than three. The merge then
// writes hit i into the buffer about H ticks after its stamp. The buffer's
// output stage holds three records ahead of the matcher and the banks take
// hits until 2,044 are used, so hits 0 to 2,046 are taken and every later
// hit of the burst joins one buffer run. The last hit is written about 3,000 cycles
// before the first becomes decidable, so the run cannot be written before the
// burst ends. Trigger windows, PRE 64 and POST 300 at 2 cycles a hit:
//
//   trigger  window over hits    taken   in the run
//   first    500 to 682          183     no
//   second   1,968 to 2,150      79      yes
//   third    2,468 to 2,646      none    yes
task automatic buffer_burst(int readout, int burst, ref logic [6:0] next_id);
  /*verilator no_inline_task*/
  string what = $sformatf("full buffer, %s", readout == NBK_READOUT_TRIGGERED ? "triggered" :
                          "combined");
  int k = BUFFER_CHIP;
  longint base;
  longint moments [$];
  longint drops_before = model.buf_drops[k];

  set_mode_all(32'(readout) | SOURCE_SELF);
  model.start_window();
  base = now_edge() + 1000;
  for (int i = 0; i < burst; i++) disc_pulse(k, i % NCH, base + 2 * i, random_offset());
  moments = '{base + 1064, base + 4000, base + 5000};
  foreach (moments[i]) begin
    trigger_at(next_id, moments[i], 20);
    next_id++;
  end
  while (now_edge() < base + 2 * burst + 1000) @(posedge clk);
  check_window(what, BUFFER_LATENCY);
  check(model.buf_drops[k] > drops_before,
        $sformatf("%s: the model dropped no hit, the burst did not fill the buffer", what));
  $display("%s: chip %0d sent %0d hits, the model dropped %0d", what, k, hits_in_stream(k),
           model.buf_drops[k] - drops_before);
  expect_buffer_counters(k, what);

  // Drained: the next hits pass, one window inside the hits and one over nothing
  model.start_window();
  base = now_edge() + 1000;
  for (int i = 0; i < 200; i++) disc_pulse(k, i % NCH, base + 3 * i, random_offset());
  moments = '{base + 300, base + 2000};
  foreach (moments[i]) begin
    trigger_at(next_id, moments[i], 20);
    next_id++;
  end
  while (now_edge() < base + 2500) @(posedge clk);
  check_window($sformatf("%s, after the drain", what), BUFFER_LATENCY);
  check(hits_in_stream(k) > 0, $sformatf("%s, after the drain: no hit sent", what));
  expect_buffer_counters(k, $sformatf("%s, after the drain", what));
endtask

task automatic test_buffer_full();
  /*verilator no_inline_task*/
  logic [6:0] next_id = 7'd1;
  int combined = 0;

  // In combined readout the 2,049 records ahead of the run leave at the
  // link's packet rate, about 760,000 cycles, so it runs only on request
  void'($value$plusargs("combined=%d", combined));
  write_all(NBK_REG_LATENCY, 32'(BUFFER_LATENCY));
  write_all(NBK_REG_POST, 32'(BUFFER_POST));
  set_mode_all(32'(NBK_READOUT_TRIGGERED) | SOURCE_SELF);
  model.buffer_checked = 1;
  model.start_window();
  sync_tile();
  check_window("sync", BUFFER_LATENCY);
  buffer_burst(NBK_READOUT_TRIGGERED, 2647, next_id);
  if (combined) buffer_burst(NBK_READOUT_COMBINED, 2647, next_id);
endtask

// -------------------------------------------------------------------
// Four syncs while the first epoch's records wait for their triggers
// -------------------------------------------------------------------

// Syncs 1,500 cycles apart. At the fourth the hits of the epoch before the
// first are still L + PRE + G from decidable, with four syncs pending. They
// and every later hit must be matched in the current time base, none stale.
task automatic stale_phase(int readout, ref logic [6:0] next_id);
  /*verilator no_inline_task*/
  string what = $sformatf("stale epochs, %s", readout == NBK_READOUT_TRIGGERED ? "triggered" :
                          "combined");
  int k = BUFFER_CHIP;
  int guard = model.sync_guard;
  longint base;
  longint commit;

  set_mode_all(32'(readout) | SOURCE_SELF);
  model.start_window();

  // Only this chip is hit, so the model trusts the new time as soon as this
  // chip has loaded it
  model.sync_guard = 500 + 480 * (depth[k] + 1);
  base = now_edge() + 1000;
  for (int i = 0; i < 40; i++) disc_pulse(k, (5 * i) % NCH, base + 10 * i, random_offset());
  trigger_at(next_id, base + 200, 20);
  next_id++;
  while (now_edge() < base + 600) @(posedge clk);

  for (int s = 0; s < 4; s++) begin
    sync_seq++;
    u_ctl.send_sync(16'h0, sync_seq, commit);
    model.note_sync(commit, 16'h0, sync_seq);
    if (s == 0 || s == 3) begin
      for (int i = 0; i < 20; i++)
        disc_pulse(k, (7 * i + 3) % NCH, commit + model.sync_guard + 20 + 10 * i, random_offset());
      trigger_at(next_id, commit + model.sync_guard + 120, 20);
      next_id++;
    end
    while (now_edge() < commit + 1500) @(posedge clk);
  end
  check(commit < base + BUFFER_LATENCY,
        $sformatf("%s: the fourth sync came at cycle %0d of the phase, after the first hits were decidable",
                  what, commit - base));
  while (now_edge() < commit + 2000) @(posedge clk);
  check_window(what, BUFFER_LATENCY);
  model.sync_guard = guard;
  $display("%s: chip %0d sent %0d hits, the fourth sync %0d cycles after the first", what, k,
           hits_in_stream(k), commit - base);
  expect_buffer_counters(k, what);
endtask

task automatic test_buffer_stale();
  /*verilator no_inline_task*/
  logic [6:0] next_id = 7'd1;
  write_all(NBK_REG_LATENCY, 32'(BUFFER_LATENCY));
  write_all(NBK_REG_POST, 32'(BUFFER_POST));
  set_mode_all(32'(NBK_READOUT_TRIGGERED) | SOURCE_SELF);
  model.buffer_checked = 1;
  model.start_window();
  sync_tile();
  check_window("sync", BUFFER_LATENCY);
  stale_phase(NBK_READOUT_TRIGGERED, next_id);
  stale_phase(NBK_READOUT_COMBINED, next_id);
endtask

// -------------------------------------------------------------------
// One place that starts every test of this file
// -------------------------------------------------------------------

string buffer_request = "";
bit buffer_finished = 0;

task automatic run_buffer_test(string name);
  /*verilator no_inline_task*/
  buffer_request = name;
  while (!buffer_finished) @(posedge clk);
endtask

initial begin
  while (buffer_request == "") @(posedge clk);
  bring_up();
  case (buffer_request)
    "tile_buffer_full": test_buffer_full();
    "tile_buffer_stale": test_buffer_stale();
    default: fail($sformatf("unknown test %s", buffer_request));
  endcase
  buffer_finished = 1;
end
