`timescale 1ps / 1ps
`include "nbk_tb.svh"

// A check made every cycle builds its message only when it fails
`define CHECK_LAZY(condition, message) \
  if (condition) nbk_tb_pkg::check_count++; \
  else `NBK_ERROR(message)

// Fine-time sampler against a reference model of its sampling windows
module nbk_fine_sampler_tb;

  localparam longint PERIOD_PS = 15625;
  localparam longint FIRST_EDGE_PS = 10000;
  localparam int RING = 16;
  localparam int SWEEP_SPACING = 5;

  // An edge in the same time step as a sampling instant races the flop that
  // samples it, so either value is accepted there and nowhere else. A pulse
  // driven with a nonblocking write (disc_late) loses that race in Verilator
  // and one driven with a blocking write (disc_now) wins it, so the bench
  // uses both to see each outcome.
  localparam longint RACE_WINDOW_PS = 0;

  logic       clk = 1'b0;
  logic       rst = 1'b1;
  logic       disc_now = 1'b0;
  logic       disc_late = 1'b0;
  wire        disc = disc_now | disc_late;
  logic       fine_enable = 1'b0;
  wire  [2:0] clk_phase;
  wire        level;
  wire  [1:0] fine;

  initial begin
    #(FIRST_EDGE_PS);
    forever begin
      clk = 1'b1;
      #(PERIOD_PS / 2);
      clk = 1'b0;
      #(PERIOD_PS - PERIOD_PS / 2);
    end
  end

  nbk_dll_model #(
      .PERIOD_PS(PERIOD_PS)
  ) dll (
      .clk      (clk),
      .clk_phase(clk_phase)
  );

  nbk_fine_sampler dut (
      .clk        (clk),
      .rst        (rst),
      .clk_phase  (clk_phase),
      .disc       (disc),
      .fine_enable(fine_enable),
      .level      (level),
      .fine       (fine)
  );

  nbk_tb_watchdog #(.DEFAULT_CYCLES(3000000)) watchdog (.clk(clk));

  function automatic longint clk_at(longint index);
    return FIRST_EDGE_PS + index * PERIOD_PS;
  endfunction

  // Index of the last clk edge at or before a time
  function automatic longint cycle_of(longint time_ps);
    return (time_ps - FIRST_EDGE_PS) / PERIOD_PS;
  endfunction

  typedef struct {
    longint rise_ps;
    longint fall_ps;
    longint cycle;
    int     offset;
  } pulse_t;

  // Test state

  string       test_name;
  int unsigned seed;
  bit          trace = 1'b0;
  string       config_label = "start";
  int          sweep_rise_cycles       [];
  int          baseline_rise_cycles    [];
  bit          baseline_valid = 1'b0;
  bit          in_sweep = 1'b0;
  bit          random_enable = 1'b0;
  longint      next_free_ps = 0;

  // Reference model state

  longint      edge_index = 0;
  bit          rst_at_edge             [RING];
  longint      phase_edges             [1:3 ] [$];
  longint      disc_times              [$   ];
  bit          disc_values             [$   ];
  bit          disc_base = 1'b0;
  pulse_t      pulses                  [$   ];
  bit          last_level = 1'b0;
  bit          last_level_valid = 1'b0;

  // Counts of one configuration, then of the whole test

  int edges_checked, cycles_checked, reset_cycles, level_rises;
  int q_counts            [4];
  int off_ideal;
  int spoiled             [4] [4];
  int coincidences        [4] [2] [2];  // sample, new value, sample took the new value
  int hidden_coincidences;
  int stopped_cycles;
  int baseline_compared;
  int reset_fine_counts   [4];
  int first_after_reset, last_in_reset;

  int total_edges = 0, total_cycles = 0, total_coincidences = 0, total_off_ideal = 0;
  int total_stopped_cycles = 0, total_baseline = 0, configs = 0;
  int total_q_counts   [4] = '{0, 0, 0, 0};
  int total_rising     [4] = '{0, 0, 0, 0};
  int aimed_beside = 0;

  function automatic void clear_counts();
    edges_checked       = 0;
    cycles_checked      = 0;
    reset_cycles        = 0;
    level_rises         = 0;
    off_ideal           = 0;
    hidden_coincidences = 0;
    stopped_cycles      = 0;
    baseline_compared   = 0;
    first_after_reset   = 0;
    last_in_reset       = 0;
    for (int q = 0; q < 4; q++) begin
      q_counts[q]          = 0;
      reset_fine_counts[q] = 0;
      for (int seen = 0; seen < 4; seen++) spoiled[q][seen] = 0;
      for (int value = 0; value < 2; value++) begin
        coincidences[q][value][0] = 0;
        coincidences[q][value][1] = 0;
      end
    end
  endfunction

  // Samples

  // Which values a flop sampling disc at instant can take: bit 1 for high,
  // bit 0 for low; prior is the value of disc just ahead of the instant
  function automatic bit [1:0] sample_at(longint instant, output bit prior);
    bit [1:0] values = 2'b00;
    prior = disc_base;
    foreach (disc_times[index]) begin
      if (disc_times[index] < instant - RACE_WINDOW_PS) prior = disc_values[index];
      else if (disc_times[index] <= instant + RACE_WINDOW_PS)
        values |= disc_values[index] ? 2'b10 : 2'b01;
      else break;
    end
    return values | (prior ? 2'b10 : 2'b01);
  endfunction

  // Phase p's sample of the window from start to stop reaches the clk domain
  // only if the phase rose once in the window and once more before next, to
  // load its resolving flop. Otherwise the flops hold an older sample, which
  // may be either value.
  function automatic bit [1:0] phase_sample(int phase, longint start, longint stop, longint next,
                                            output longint instant, output bit prior,
                                            output bit known);
    int in_window = 0;
    int resolving = 0;
    instant = -1;
    prior   = 1'b0;
    known   = 1'b0;
    foreach (phase_edges[phase][index]) begin
      longint at = phase_edges[phase][index];
      if (at == start || at == stop || at == next)
        `NBK_ERROR($sformatf("phase %0d rose on a clk edge at %0d ps", phase, at));
      if (at > start && at < stop) begin
        in_window++;
        instant = at;
      end else if (at > stop && at < next) resolving++;
    end
    if (in_window > 1 || resolving > 1)
      `NBK_ERROR($sformatf("phase %0d rose twice in a period after %0d ps", phase, start));
    if (in_window != 1 || resolving != 1) return 2'b11;
    known = 1'b1;
    return sample_at(instant, prior);
  endfunction

  // The (level, q) pairs that sample values allow, as bit {level, q}. Samples
  // are in window order: phase 1, 2, 3, then phase 0 at the window's end.
  function automatic bit [7:0] allowed_pairs(bit [1:0] values[4]);
    bit [7:0] pairs = 8'h00;
    for (int combination = 0; combination < 16; combination++) begin
      int q = 0;
      bit possible = 1'b1;
      for (int index = 0; index < 4; index++)
      if (!values[index][combination[index]]) possible = 1'b0;
      if (!possible) continue;
      for (int index = 3; index >= 0; index--) if (combination[index]) q = index;
      pairs[{combination[3], 2'(q)}] = 1'b1;
    end
    return pairs;
  endfunction

  function automatic string pair_text(bit [7:0] pairs);
    string text = "";
    for (int pair = 0; pair < 8; pair++)
    if (pairs[pair]) text = {text, $sformatf(" %0d/%0d", pair / 4, pair % 4)};
    return text;
  endfunction

  function automatic string window_text(longint start, longint instants[4], bit known[4],
                                        bit [1:0] values[4]);
    string text = $sformatf("window from %0d ps, phases at", start);
    for (int index = 0; index < 4; index++) begin
      if (known[index]) text = {text, $sformatf(" +%0d", instants[index] - start)};
      else text = {text, " (none)"};
    end
    text = {text, ", disc changes at"};
    foreach (disc_times[index]) begin
      longint at = disc_times[index] - start;
      if (at >= 0) text = {text, " +"};
      else text = {text, " "};
      if (disc_values[index]) text = {text, $sformatf("%0d (up)", at)};
      else text = {text, $sformatf("%0d (down)", at)};
    end
    text = {text, ", samples"};
    for (int index = 0; index < 4; index++)
    text = {text, values[index] == 2'b11 ? " x" : values[index] == 2'b10 ? " 1" : " 0"};
    return text;
  endfunction

  // A level mismatch is judged on the phase-0 sample alone, a fine one on the pair
  function automatic string mismatch(longint cycle, logic seen_level, logic [1:0] seen_fine,
                                     bit level_only, bit [7:0] pairs, longint start,
                                     longint instants[4], bit known[4], bit [1:0] values[4]);
    string seen = $sformatf("level/fine %0d/%0d", seen_level, seen_fine);
    string expected = {"level/fine one of", pair_text(pairs)};
    string window = window_text(start, instants, known, values);
    if (level_only) begin
      seen     = $sformatf("level %0d", seen_level);
      expected = values[3] == 2'b11 ? "level 0 or 1" : values[3] == 2'b10 ? "level 1" : "level 0";
    end
    return $sformatf(
        "%s: cycle %0d: %s, expected %s; %s", config_label, cycle, seen, expected, window
    );
  endfunction

  function automatic string stamp_mismatch(pulse_t pulse, longint cycle);
    longint offset = pulse.rise_ps - clk_at(pulse.cycle);
    return $sformatf(
        "%s: edge at %0d ps (cycle %0d + %0d ps): level rose in cycle %0d",
        config_label,
        pulse.rise_ps,
        pulse.cycle,
        offset,
        cycle
    );
  endfunction

  // One cycle of the outputs against the model

  task automatic check_cycle(longint cycle, logic seen_level, logic [1:0] seen_fine, logic enable);
    longint       start = clk_at(cycle - 2);
    longint       stop = clk_at(cycle - 1);
    longint       next = clk_at(cycle);
    bit     [1:0] values                                  [4];
    bit           prior                                   [4];
    bit           known                                   [4];
    longint       instants                                [4];
    bit     [1:0] ideal                                   [4];
    bit     [7:0] pairs;
    bit     [7:0] ideal_pairs;
    bit           fine_checked = !rst_at_edge[cycle%RING];
    bit           stopped = 1'b0;
    bit           rise;

    for (int phase = 1; phase <= 3; phase++) begin
      bit ideal_prior;
      values[phase-1] =
          phase_sample(phase, start, stop, next, instants[phase-1], prior[phase-1], known[phase-1]);
      if (!known[phase-1]) stopped = 1'b1;
      ideal[phase-1] = sample_at(start + dll.nominal_delay(phase), ideal_prior);
    end
    instants[3] = stop;
    known[3]    = 1'b1;
    values[3]   = sample_at(stop, prior[3]);
    ideal[3]    = values[3];
    pairs       = allowed_pairs(values);
    ideal_pairs = allowed_pairs(ideal);

    cycles_checked++;
    if (stopped) stopped_cycles++;
    `CHECK_LAZY(values[3][seen_level], mismatch(
                cycle, seen_level, seen_fine, 1'b1, pairs, start, instants, known, values));
    if (!fine_checked) begin
      reset_cycles++;
      reset_fine_counts[seen_fine]++;
    end else if (!enable) begin
      `CHECK_LAZY(seen_fine == 2'd0, $sformatf(
                  "%s: cycle %0d: fine %0d with fine_enable 0", config_label, cycle, seen_fine));
    end else begin
      `CHECK_LAZY(pairs[{seen_level, seen_fine}], mismatch(
                  cycle, seen_level, seen_fine, 1'b0, pairs, start, instants, known, values));
      if (!ideal_pairs[{seen_level, seen_fine}]) begin
        int ideal_q = 0;
        for (int q = 3; q >= 0; q--) if (ideal_pairs[{seen_level, 2'(q)}]) ideal_q = q;
        off_ideal++;
        spoiled[ideal_q][seen_fine]++;
      end
    end

    // Which way each coincidence went, where the outputs tell
    for (int index = 0; index < 4; index++) begin
      bit [1:0] forced[4];
      bit [7:0] took_new, took_old;
      bit new_value = !prior[index];
      if (!known[index] || values[index] != 2'b11) continue;
      forced        = values;
      forced[index] = new_value ? 2'b10 : 2'b01;
      took_new      = allowed_pairs(forced);
      forced[index] = new_value ? 2'b01 : 2'b10;
      took_old      = allowed_pairs(forced);
      if (enable && fine_checked) begin
        if (took_new[{seen_level, seen_fine}] && !took_old[{seen_level, seen_fine}])
          coincidences[index][new_value][1]++;
        else if (took_old[{seen_level, seen_fine}] && !took_new[{seen_level, seen_fine}])
          coincidences[index][new_value][0]++;
        else hidden_coincidences++;
      end else if (index == 3) begin
        coincidences[3][new_value][seen_level==new_value]++;
      end else hidden_coincidences++;
    end

    // Level rises: the coarse stamp is the cycle two before
    rise = last_level_valid && seen_level && !last_level;
    if (rise) begin
      pulse_t pulse;
      level_rises++;
      if (pulses.size() == 0) begin
        `NBK_ERROR($sformatf(
                   "%s: cycle %0d: level rose with no discriminator edge", config_label, cycle));
      end else begin
        pulse = pulses.pop_front();
        `CHECK_LAZY(
            pulse.rise_ps >= start - RACE_WINDOW_PS && pulse.rise_ps <= stop + RACE_WINDOW_PS,
            stamp_mismatch(pulse, cycle));
        if (fine_checked) edges_checked++;
        if (fine_checked && enable) q_counts[seen_fine]++;
        if (in_sweep) sweep_rise_cycles[pulse.offset] = int'(cycle - pulse.cycle);
        if (trace)
          $display("%s: %s, fine %0d", config_label, stamp_mismatch(pulse, cycle), seen_fine);
      end
    end
    last_level       = seen_level;
    last_level_valid = 1'b1;
  endtask

  // Drops what no later check needs
  function automatic void prune(longint start);
    for (int phase = 1; phase <= 3; phase++)
    while (phase_edges[phase].size() > 0 && phase_edges[phase][0] < start)
    void'(phase_edges[phase].pop_front());
    while (disc_times.size() > 0 && disc_times[0] < start - RACE_WINDOW_PS) begin
      disc_base = disc_values.pop_front();
      void'(disc_times.pop_front());
    end
  endfunction

  // Edge recorders and the per-cycle check
  for (genvar phase = 1; phase <= 3; phase++) begin : g_phase_monitor
    always @(posedge clk_phase[phase-1]) phase_edges[phase].push_back($time);
  end

  always @(disc) begin
    disc_times.push_back($time);
    disc_values.push_back(disc);
  end

  always @(posedge clk) begin
    logic       seen_level;
    logic [1:0] seen_fine;
    logic       enable;
    seen_level                   = level;
    seen_fine                    = fine;
    enable                       = fine_enable;
    rst_at_edge[edge_index%RING] = rst;
    if (clk_at(edge_index) != $time)
      `NBK_ERROR($sformatf("clk edge %0d at %0d ps", edge_index, $time));
    if (edge_index >= 3) begin
      check_cycle(edge_index - 1, seen_level, seen_fine, enable);
      prune(clk_at(edge_index - 2));
    end
    edge_index++;
  end

  // The outputs come from clk-domain flops and fine_enable, which is driven at clk edges
  always @(level or fine) begin
    if ($time > FIRST_EDGE_PS && ($time - FIRST_EDGE_PS) % PERIOD_PS != 0)
      `NBK_ERROR($sformatf("level/fine changed to %0d/%0d between clk edges", level, fine));
  end

  // Stimulus

  task automatic wait_until(longint time_ps);
    if (time_ps > $time) #(time_ps - $time);
  endtask

  // To the clk edge of the given index, so that a nonblocking write takes
  // effect in the cycle that starts there
  task automatic at_edge(longint index);
    wait_until(clk_at(index) - 1);
    @(posedge clk);
  endtask

  task automatic drive_pulse(longint rise_ps, longint fall_ps, int offset);
    pulse_t pulse;
    if (rise_ps - next_free_ps < 2 * PERIOD_PS || fall_ps - rise_ps < 2 * PERIOD_PS)
      `NBK_ERROR($sformatf(
                 "pulse from %0d to %0d ps breaks the discriminator timing", rise_ps, fall_ps));
    pulse.rise_ps = rise_ps;
    pulse.fall_ps = fall_ps;
    pulse.cycle   = cycle_of(rise_ps);
    pulse.offset  = offset;
    pulses.push_back(pulse);
    if ($urandom_range(1)) begin
      wait_until(rise_ps);
      disc_now = 1'b1;
      wait_until(fall_ps);
      disc_now = 1'b0;
    end else begin
      wait_until(rise_ps);
      disc_late <= 1'b1;
      wait_until(fall_ps);
      disc_late <= 1'b0;
    end
    next_free_ps = fall_ps;
  endtask

  function automatic string enable_text(bit enable);
    if (enable) return "on";
    return "off";
  endfunction

  function automatic string phases_text();
    return $sformatf("phases %s, %s, %s", dll.phase_text(1), dll.phase_text(2), dll.phase_text(3));
  endfunction

  task automatic begin_config(string label, bit enable);
    at_edge(edge_index + 1);
    fine_enable <= enable;
    at_edge(edge_index + 3);
    config_label = $sformatf("%s, fine %s, %s", label, enable_text(enable), phases_text());
    clear_counts();
  endtask

  // Waits until the last pulse has shown and reports the counts
  task automatic end_config(int expected_edges, bit stopped_phase);
    int    coincidence_total = 0;
    string text;
    wait_until(next_free_ps + 4 * PERIOD_PS);
    at_edge(edge_index + 4);
    `NBK_CHECK(pulses.size() == 0, $sformatf(
               "%s: %0d discriminator edges never seen on level", config_label, pulses.size()));
    `NBK_CHECK_EQ(level_rises, expected_edges, $sformatf("%s: level rises", config_label));
    pulses.delete();
    for (int index = 0; index < 4; index++)
      for (int value = 0; value < 2; value++)
        coincidence_total += coincidences[index][value][0] + coincidences[index][value][1];
    text = $sformatf(
        "%s: %0d edges checked in %0d cycles, q 0-3 %0d %0d %0d %0d",
        config_label,
        edges_checked,
        cycles_checked,
        q_counts[0],
        q_counts[1],
        q_counts[2],
        q_counts[3]
    );
    text = {text, $sformatf(", %0d coincidences (sample took/missed the edge:", coincidence_total)};
    for (int index = 0; index < 4; index++)
      text = {
        text,
        $sformatf(
            " phase %0d rising %0d/%0d falling %0d/%0d",
            (index + 1) % 4,
            coincidences[index][1][1],
            coincidences[index][1][0],
            coincidences[index][0][1],
            coincidences[index][0][0]
        )
      };
    text = {
      text,
      $sformatf(
          "; %0d not visible), %0d cycles with q unlike the ideal phases'",
          hidden_coincidences,
          off_ideal
      )
    };
    if (baseline_compared > 0)
      text = {
        text, $sformatf(", level equal to the first sweep at %0d offsets", baseline_compared)
      };
    $display("fine_sampler %s: %s", test_name, text);
    if (stopped_phase) begin
      text = "";
      for (int ideal_q = 0; ideal_q < 4; ideal_q++)
      for (int seen = 0; seen < 4; seen++)
      if (spoiled[ideal_q][seen] > 0)
        text = {text, $sformatf(" %0d->%0d x%0d", ideal_q, seen, spoiled[ideal_q][seen])};
      $display(
          "fine_sampler %s: %s: %0d cycles without a sample of every phase, q spoiled (ideal->seen):%s",
          test_name, config_label, stopped_cycles, text == "" ? " none" : text);
    end
    total_edges += edges_checked;
    total_cycles += cycles_checked;
    total_coincidences += coincidence_total;
    total_off_ideal += off_ideal;
    total_stopped_cycles += stopped_cycles;
    total_baseline += baseline_compared;
    for (int index = 0; index < 4; index++) begin
      total_q_counts[index] += q_counts[index];
      total_rising[index] += coincidences[index][1][0] + coincidences[index][1][1];
    end
    configs++;
  endtask

  // Every edge time in one period in 1 ps steps, each edge in its own
  // pulse. The fall offsets are a permutation of the period too, so every
  // falling edge also lands once on each sampling instant.
  task automatic sweep(string label, bit enable, bit make_baseline, bit stopped_phase = 1'b0);
    longint first_cycle;
    int     fall_step;
    int     fall_start;
    begin_config(label, enable);
    do
      fall_step = $urandom_range(PERIOD_PS - 1, 1);
    while (fall_step % 5 == 0 || fall_step % 5 == 4);
    fall_start        = $urandom_range(PERIOD_PS - 1);
    first_cycle       = edge_index + 2;
    sweep_rise_cycles = new[PERIOD_PS];
    foreach (sweep_rise_cycles[offset]) sweep_rise_cycles[offset] = -1;
    in_sweep     = 1'b1;
    next_free_ps = clk_at(first_cycle) - 2 * PERIOD_PS;
    for (int offset = 0; offset < PERIOD_PS; offset++) begin
      longint cycle = first_cycle + SWEEP_SPACING * offset;
      longint rise_ps = clk_at(cycle) + offset;
      longint extra = (longint'(fall_step) * offset + fall_start) % PERIOD_PS;
      drive_pulse(rise_ps, rise_ps + 2 * PERIOD_PS + extra, offset);
    end
    wait_until(next_free_ps + 4 * PERIOD_PS);
    at_edge(edge_index + 4);
    in_sweep = 1'b0;

    // Level against the first sweep of the test; an edge on a clk edge may go either way
    if (baseline_valid) begin
      for (int offset = 1; offset < PERIOD_PS; offset++) begin
        `CHECK_LAZY(sweep_rise_cycles[offset] == baseline_rise_cycles[offset], $sformatf(
                    "%s: edge %0d ps after a clk edge: level rose %0d cycles later, %0d in the first sweep",
                    config_label,
                    offset,
                    sweep_rise_cycles[offset],
                    baseline_rise_cycles[offset]
                    ));
        baseline_compared++;
      end
    end
    if (make_baseline) begin
      baseline_rise_cycles = sweep_rise_cycles;
      baseline_valid       = 1'b1;
    end
    end_config(PERIOD_PS, stopped_phase);
  endtask

  task automatic set_offsets(int offset_1, int offset_2, int offset_3);
    dll.set_offset(1, offset_1);
    dll.set_offset(2, offset_2);
    dll.set_offset(3, offset_3);
    at_edge(edge_index + 3);
  endtask

  // Sampling instant after a clk edge, phase 0 being the clk edge itself
  function automatic longint instant_delay(int phase);
    if (phase == 0) return 0;
    return dll.edge_delay(phase);
  endfunction

  // Edges and falls aimed at sampling instants and 1 ps either side of them
  task automatic aimed(string label, int count);
    begin_config(label, 1'b1);
    random_enable = 1'b1;
    fork
      while (random_enable) begin
        @(posedge clk);
        if ($urandom_range(7) == 0) fine_enable <= !fine_enable;
      end
    join_none
    next_free_ps = clk_at(edge_index + 2) - 2 * PERIOD_PS;
    for (int index = 0; index < count; index++) begin
      longint cycle = cycle_of(next_free_ps) + 3;
      int     target = $urandom_range(3);
      int     beside = int'($urandom_range(3)) - 1;
      int     fall_target = $urandom_range(3);
      int     fall_beside = int'($urandom_range(2)) - 1;
      longint rise_ps, fall_ps;
      if (beside == 2) beside = 0;
      rise_ps = clk_at(cycle) + instant_delay(target) + beside;
      if (rise_ps < next_free_ps + 2 * PERIOD_PS) begin
        cycle++;
        rise_ps += PERIOD_PS;
      end
      fall_ps = clk_at(cycle + 2) + instant_delay(fall_target) + fall_beside;
      if (fall_ps < rise_ps + 2 * PERIOD_PS) fall_ps += PERIOD_PS;
      if (beside != 0) aimed_beside++;
      drive_pulse(rise_ps, fall_ps, 0);
    end
    random_enable = 1'b0;
    end_config(count, 1'b0);
  endtask

  // Synchronous resets of 1 to 4 cycles with an edge near each
  task automatic resets(int rounds);
    int where_counts[5] = '{0, 0, 0, 0, 0};
    begin_config("resets", 1'b1);
    next_free_ps = $time - 2 * PERIOD_PS;
    for (int round = 0; round < rounds; round++) begin
      longint first_reset = cycle_of(next_free_ps) + 4;
      int     length = $urandom_range(4, 1);
      int     where = $urandom_range(4);
      longint edge_cycle;
      longint rise_ps;
      case (where)
        0:       edge_cycle = first_reset + length;  // first cycle out of reset
        1:       edge_cycle = first_reset + length - 1;  // last reset cycle
        2:       edge_cycle = first_reset + $urandom_range(length - 1);
        3:       edge_cycle = first_reset + length + 1;
        default: edge_cycle = first_reset - 1;
      endcase
      where_counts[where]++;
      rise_ps = clk_at(edge_cycle) + $urandom_range(PERIOD_PS - 1);
      if ($urandom_range(3) == 0) rise_ps = clk_at(edge_cycle) + instant_delay($urandom_range(3));
      if (rise_ps < next_free_ps + 2 * PERIOD_PS) rise_ps = next_free_ps + 2 * PERIOD_PS;
      fork
        begin
          at_edge(first_reset);
          rst <= 1'b1;
          if ($urandom_range(1)) fine_enable <= !fine_enable;
          at_edge(first_reset + length);
          rst <= 1'b0;
        end
        drive_pulse(rise_ps, rise_ps + 2 * PERIOD_PS + $urandom_range(PERIOD_PS), 0);
      join
    end
    first_after_reset = where_counts[0];
    last_in_reset     = where_counts[1];
    end_config(rounds, 1'b0);
    $display(
        "fine_sampler %s: edges in the first cycle after reset %0d, in the last reset cycle %0d, earlier in reset %0d, a cycle later %0d, a cycle before %0d; %0d cycles after a reset edge, fine 0-3 there %0d %0d %0d %0d",
        test_name, where_counts[0], where_counts[1], where_counts[2], where_counts[3],
        where_counts[4], reset_cycles, reset_fine_counts[0], reset_fine_counts[1],
        reset_fine_counts[2], reset_fine_counts[3]);
  endtask

  // Test selection

  task automatic require(bit condition, string what);
    `NBK_CHECK(condition, $sformatf("test %s did not reach: %s", test_name, what));
  endtask

  initial begin
    int never_started;
    never_started = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "ideal";
    trace = $test$plusargs("trace");
    void'($value$plusargs("error_limit=%d", nbk_tb_pkg::error_limit));
    void'($value$plusargs("never_started=%d", never_started));
    seed = nbk_tb_pkg::tb_seed();
    void'($urandom(seed));
    for (int phase = 1; phase <= 3; phase++) if (never_started[phase-1]) dll.never_start(phase);

    at_edge(4);
    rst <= 1'b0;

    case (test_name)
      "ideal": begin
        sweep("ideal", 1'b1, 1'b1);
        sweep("ideal", 1'b0, 1'b0);
        require(total_baseline == PERIOD_PS - 1, "level compared at every offset");
      end
      "offsets": begin
        set_offsets(300, 300, 300);
        sweep("late", 1'b1, 1'b0);
        set_offsets(-500, -500, -500);
        sweep("early", 1'b1, 1'b0);
        set_offsets(300, -500, 150);
        sweep("uneven", 1'b1, 1'b0);
        sweep("uneven", 1'b0, 1'b0);
        set_offsets(-800, 600, -350);
        sweep("uneven", 1'b1, 1'b0);
        // Phase 1 after phase 2: q still names the first high sample in phase order
        set_offsets(4000, 0, 0);
        sweep("phase 1 past phase 2", 1'b1, 1'b0);
        require(total_off_ideal > 0, "q moved by misplaced phases");
      end
      "stopped": begin
        sweep("ideal", 1'b1, 1'b1);
        for (int phase = 1; phase <= 3; phase++) begin
          dll.stop_high(phase);
          sweep($sformatf("phase %0d stopped high", phase), 1'b1, 1'b0, 1'b1);
          dll.run(phase);
          dll.stop_low(phase);
          sweep($sformatf("phase %0d stopped low", phase), 1'b1, 1'b0, 1'b1);
          dll.run(phase);
        end
        for (int phase = 1; phase <= 3; phase++) dll.stop_high(phase);
        sweep("every phase stopped high", 1'b1, 1'b0, 1'b1);
        for (int phase = 1; phase <= 3; phase++) dll.run(phase);
        dll.stop_high(1);
        dll.stop_low(3);
        sweep("phase 1 high and phase 3 low", 1'b0, 1'b0, 1'b1);
        require(total_baseline == 8 * (PERIOD_PS - 1), "level compared with the ideal sweep");
        require(total_stopped_cycles > 8 * PERIOD_PS, "cycles with a stopped phase");
      end
      "never_started": begin
        require(never_started != 0, "a phase that never started (+never_started=mask)");
        sweep("never started", 1'b1, 1'b0, 1'b1);
        sweep("never started", 1'b0, 1'b0, 1'b1);
        require(total_stopped_cycles > 2 * PERIOD_PS, "cycles without a phase");
      end
      "coincidence": begin
        aimed("ideal, aimed", 3000);
        set_offsets(300, -500, 150);
        aimed("uneven, aimed", 3000);
        set_offsets(-700, 450, -250);
        aimed("uneven, aimed", 3000);
        for (int index = 0; index < 4; index++)
        require(total_rising[index] >= 50, $sformatf("rising edges on sample %0d", index));
        require(aimed_beside > 1000, "edges 1 ps beside a sampling instant");
      end
      "reset": begin
        resets(3000);
        require(first_after_reset > 300 && last_in_reset > 300, "edges at the end of reset");
      end
      default: `NBK_ERROR($sformatf("unknown test %s", test_name));
    endcase

    require(total_edges > 0, "edges checked");
    if (test_name inside {"ideal", "offsets", "stopped"})
      for (int q = 0; q < 4; q++) require(total_q_counts[q] > 0, $sformatf("q = %0d", q));
    $display(
        "fine_sampler %s: %0d configurations, %0d edges and %0d cycles checked, %0d coincidences, race window %0d ps",
        test_name, configs, total_edges, total_cycles, total_coincidences, RACE_WINDOW_PS);
    `NBK_FINISH;
  end

endmodule
