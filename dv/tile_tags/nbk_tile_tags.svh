// Lowest matching trigger ID on the tile, included in the tile testbench module

localparam int TAGS_LATENCY = 1000;
localparam int TAGS_WINDOW = 200;

function automatic int tags_summary_hits(int k, int id);
  foreach (model.seen[k][i]) begin
    automatic logic [63:0] p = model.seen[k][i].bits;
    if (model.seen[k][i].kind == NBK_KIND_CTRL && p[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_SUMMARY &&
        int'(p[NBK_SUM_ID_HI:NBK_SUM_ID_LO]) == id % 128 && !p[NBK_SUM_LATE] && !p[NBK_SUM_BUSY] &&
        !p[NBK_SUM_MISSED])
      return int'(p[NBK_SUM_HITS_HI:NBK_SUM_HITS_LO]);
  end
  return -1;
endfunction

// Four hits on the root at h to h + 10, then TRIGs 200 cycles apart, which
// is the time of one field group on the controller's link. Each is given as
// ID, T - h and the cycles from T to its sending. The first trigger stays live
// for the hits while its window misses them. Every hit must leave tagged with
// `expected_id` and multi-match set, and only that trigger's summary may
// count them. Trigger `busy_id` finds its slot busy and has no summary of
// its own.
task automatic tags_phase(string what, int readout, int ids [$], int moments [$], int delays [$],
                          int expected_id, int busy_id = -1);
  /*verilator no_inline_task*/
  int offsets [4] = '{0, 3, 7, 10};
  int hits = 0;
  longint h;

  set_mode_all(32'(readout) | SOURCE_SELF);
  model.start_window();
  h = now_edge() + 1000;
  foreach (offsets[i]) disc_pulse(ROOT, (NCH / 4) * i + $urandom_range(0, NCH / 4 - 1),
                                  h + longint'(offsets[i]), random_offset());
  foreach (ids[i]) trigger_at(7'(ids[i]), h + longint'(moments[i]), delays[i]);
  foreach (model.trigs[i])
    $display("%s: TRIG %0d with T = h + %0d committed at h + %0d, age %0d at the root", what,
             model.trigs[i].id, model.trigs[i].moment - h, model.trigs[i].commit - h,
             model.trigs[i].commit - model.trigs[i].moment + model.root_delay);
  check_window(what, TAGS_LATENCY);

  foreach (model.seen[ROOT][i]) begin
    automatic record_t r = model.seen[ROOT][i];
    if (r.kind == NBK_KIND_CTRL) continue;
    hits++;
    check(r.kind == NBK_KIND_TAG && int'(r.bits[NBK_HIT_TRIG_HI:NBK_HIT_TRIG_LO]) ==
              expected_id % NBK_TRIG_SLOTS && r.bits[NBK_HIT_MULTI],
          $sformatf("%s: hit left as %s, expected tagged slot %0d with multi-match", what,
                    packet_str(r.kind, r.bits), expected_id % NBK_TRIG_SLOTS));
  end
  check(hits == 4, $sformatf("%s: %0d hits left, expected 4", what, hits));
  foreach (ids[i]) begin
    automatic int want = (ids[i] % 128 == expected_id % 128) ? 4 : (ids[i] == busy_id) ? -1 : 0;
    automatic int seen = tags_summary_hits(ROOT, ids[i]);
    check(seen == want, $sformatf("%s: summary of trigger %0d counts %0d hits, expected %0d", what,
                                  ids[i] % 128, seen, want));
  end
  $display("%s: summary of trigger %0d counts %0d of the 4 hits", what, expected_id % 128,
           tags_summary_hits(ROOT, expected_id));
endtask

task automatic test_tags_lowest_id();
  /*verilator no_inline_task*/
  bring_up();
  // Exact ages at the root. The model otherwise allows 400 cycles of link
  // delay on each age, and the latest TRIG comes closer to L than that.
  model.root_delay = line_cycles[LINE_CTL_DOWN] + 1;
  write_all(NBK_REG_LATENCY, 32'(TAGS_LATENCY));
  write_all(NBK_REG_PRE, 32'(TAGS_WINDOW));
  write_all(NBK_REG_POST, 32'(TAGS_WINDOW));
  model.start_window();
  sync_tile();
  check_window("sync", TAGS_LATENCY);

  // The filed case, with IDs past 127 in the first phase
  tags_phase("triggered, a = 120", NBK_READOUT_TRIGGERED, '{120, 126, 129}, '{300, 100, 150},
             '{200, 600, 750}, 126);
  tags_phase("combined, a = 2", NBK_READOUT_COMBINED, '{2, 8, 11}, '{300, 100, 150},
             '{200, 600, 750}, 8);

  // a + 9 accepted before a + 6, a turn of the ID ring later: a + 72 finds
  // the slot of a busy, and a + 134 is a + 6
  tags_phase("triggered, a + 9 before a + 6, a = 12", NBK_READOUT_TRIGGERED, '{12, 21, 84, 146},
             '{300, 150, 120, 100}, '{0, 350, 580, 800}, 146, 84);
  expect_trigger_counters("trigger counters");
endtask

task automatic run_tags_test(string name);
  /*verilator no_inline_task*/
  case (name)
    "tile_tags_lowest_id": test_tags_lowest_id();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
