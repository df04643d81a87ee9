// Sampler smoke test: discriminator edges swept over the period, with ideal,
// misplaced and stopped phases, fine time on and off
module nbk_fine_sampler_design_tb;

  `include "nbk_tb.svh"

  timeunit 1ps; timeprecision 1ps;

  // The period is 1 ps short of 64 MHz, so that a quarter is a whole number
  // of picoseconds
  localparam longint PERIOD = 15624;
  localparam longint QUARTER = PERIOD / 4;
  localparam int PHASES = 3;

  // No edge is placed closer than this to a sampling instant, because which
  // side of it a coinciding edge falls on is left to the simulator
  localparam longint MARGIN = 50;

  localparam longint HIGH_CYCLES = 3;
  localparam int PULSE_CYCLES = 7;

  typedef enum int {
    RUNNING,
    STOPPED_HIGH,
    STOPPED_LOW,
    NEVER_STARTED
  } phase_mode_t;

  // Clocks: clk edge k is at k * PERIOD, and phase p rises p quarters plus
  // its offset after each clk edge
  logic                     clk = 1'b0;
  logic        [PHASES-1:0] clk_phase = '0;
  longint                   phase_offset   [PHASES];
  phase_mode_t              phase_mode     [PHASES];

  initial begin
    #(PERIOD);
    forever begin
      clk = 1'b1;
      #(PERIOD / 2);
      clk = 1'b0;
      #(PERIOD - PERIOD / 2);
    end
  end

  for (genvar phase = 0; phase < PHASES; phase++) begin : g_phase_clock
    initial begin
      longint rise;
      // Starts once the arguments are read
      #1;
      for (longint edge_index = 1;; edge_index++) begin
        rise = edge_index * PERIOD + (longint'(phase) + 1) * QUARTER + phase_offset[phase];
        #(rise - $time);
        if (phase_mode[phase] == RUNNING || phase_mode[phase] == STOPPED_HIGH) begin
          clk_phase[phase] = 1'b1;
        end
        #(PERIOD / 2);
        if (phase_mode[phase] != STOPPED_HIGH) clk_phase[phase] = 1'b0;
      end
    end
  end

  nbk_tb_watchdog u_watchdog (.clk(clk));

  // DUT
  logic       rst = 1'b1;
  logic       disc = 1'b0;
  logic       fine_enable = 1'b0;
  wire        level;
  wire  [1:0] fine;

  nbk_fine_sampler dut (
      .clk        (clk),
      .rst        (rst),
      .clk_phase  (clk_phase),
      .disc       (disc),
      .fine_enable(fine_enable),
      .level      (level),
      .fine       (fine)
  );

  // Expected hits, each with the cycle that must show the rising edge of level
  typedef struct {
    longint cycle;
    bit     check_fine;
    int     fine;
  } hit_t;

  hit_t        expected            [$];
  longint      cycle = 0;
  logic        level_before = 1'b1;
  int unsigned hits_seen = 0;
  int unsigned fine_counts         [4] = '{0, 0, 0, 0};

  always @(posedge clk) cycle <= cycle + 1;

  // Outputs are read in the middle of each cycle
  always @(negedge clk) begin
    if (!rst) begin
      if (!fine_enable) `NBK_CHECK_EQ(fine, 2'd0, "fine with fine time off");

      if (expected.size() != 0 && expected[0].cycle < cycle) begin
        `NBK_ERROR($sformatf("no rising edge of level in cycle %0d", expected[0].cycle));
        void'(expected.pop_front());
      end

      if (level && !level_before) begin
        hits_seen++;
        if (expected.size() == 0) begin
          `NBK_ERROR($sformatf("rising edge of level in cycle %0d, none expected", cycle));
        end else begin
          `NBK_CHECK_EQ(cycle, expected[0].cycle, "cycle of the rising edge of level");
          if (expected[0].check_fine) begin
            `NBK_CHECK_EQ(int'(fine), expected[0].fine, $sformatf("fine in cycle %0d", cycle));
            fine_counts[fine]++;
          end
          void'(expected.pop_front());
        end
      end
    end
    level_before = level;
  end

  // Sampling instant of phase p + 1 in the window that starts at window_start
  function automatic longint instant(int phase, longint window_start);
    return window_start + (longint'(phase) + 1) * QUARTER + phase_offset[phase];
  endfunction

  function automatic bit near(longint edge_time, longint at);
    return edge_time > at - MARGIN && edge_time < at + MARGIN;
  endfunction

  function automatic bit near_instant(longint edge_time);
    longint window_start;
    for (longint window = edge_time / PERIOD - 1; window <= edge_time / PERIOD + 1; window++) begin
      window_start = window * PERIOD;
      if (near(edge_time, window_start)) return 1'b1;
      for (int phase = 0; phase < PHASES; phase++) begin
        if (near(edge_time, instant(phase, window_start))) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Edges swept over a period in steps of step_ps, one pulse every
  // PULSE_CYCLES cycles
  task automatic sweep(longint step_ps, bit check_fine);
    longint pulse_cycle = cycle + 2;
    longint edge_time;
    longint window;
    int     first_high;
    bit     all_running = 1'b1;

    for (int phase = 0; phase < PHASES; phase++) begin
      if (phase_mode[phase] != RUNNING) all_running = 1'b0;
    end

    for (longint offset = 0; offset < PERIOD; offset += step_ps) begin
      edge_time = pulse_cycle * PERIOD + offset;
      pulse_cycle += longint'(PULSE_CYCLES);
      if (near_instant(edge_time)) continue;

      // The first phase-0 sample to see the edge is at clk edge window + 1
      window     = edge_time / PERIOD;
      first_high = PHASES;
      for (int phase = PHASES - 1; phase >= 0; phase--) begin
        if (edge_time < instant(phase, window * PERIOD)) first_high = phase;
      end
      expected.push_back('{cycle: window + 2, check_fine: check_fine && all_running,
                         fine: first_high});

      #(edge_time - $time);
      disc = 1'b1;
      #(HIGH_CYCLES * PERIOD);
      disc = 1'b0;
    end

    repeat (PULSE_CYCLES) @(negedge clk);
    `NBK_CHECK(expected.size() == 0, $sformatf("%0d expected edges not seen", expected.size()));
    expected.delete();
  endtask

  // Phases from the arguments: +offset1= to +offset3= in ps and +mode1= to
  // +mode3= (running, high, low or never). A phase stopped high or low runs
  // until after the reset, so its flops hold samples of disc, and a phase
  // never started is never clocked.
  initial begin
    phase_mode_t requested[PHASES];
    string       text;

    for (int phase = 0; phase < PHASES; phase++) begin
      phase_offset[phase] = 0;
      requested[phase]    = RUNNING;
      void'($value$plusargs($sformatf("offset%0d=%%d", phase + 1), phase_offset[phase]));
      if ($value$plusargs($sformatf("mode%0d=%%s", phase + 1), text)) begin
        case (text)
          "running": requested[phase] = RUNNING;
          "high":    requested[phase] = STOPPED_HIGH;
          "low":     requested[phase] = STOPPED_LOW;
          "never":   requested[phase] = NEVER_STARTED;
          default:   `NBK_ERROR($sformatf("unknown phase mode %s", text));
        endcase
      end
      if (phase_offset[phase] <= -QUARTER / 2 || phase_offset[phase] >= QUARTER / 2) begin
        `NBK_ERROR($sformatf("offset of phase %0d must stay within half a quarter", phase + 1));
      end
      phase_mode[phase] = (requested[phase] == NEVER_STARTED) ? NEVER_STARTED : RUNNING;
    end

    repeat (4) @(negedge clk);
    rst = 1'b0;
    repeat (4) @(negedge clk);
    phase_mode = requested;
    repeat (4) @(negedge clk);

    fine_enable = 1'b1;
    sweep(61, 1'b1);
    $display("fine time on: %0d hits, fine 0 to 3 seen %0d, %0d, %0d, %0d times", hits_seen,
             fine_counts[0], fine_counts[1], fine_counts[2], fine_counts[3]);

    @(negedge clk);
    fine_enable = 1'b0;
    sweep(67, 1'b0);
    $display("fine time on and off: %0d hits", hits_seen);

    `NBK_FINISH;
  end

endmodule
