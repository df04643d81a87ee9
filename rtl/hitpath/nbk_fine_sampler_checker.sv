// Assertions for nbk_fine_sampler, bound into every instance
module nbk_fine_sampler_checker (
    input logic       clk,
    input logic [2:0] clk_phase,
    input logic       disc,
    input logic       fine_enable,
    input logic       level,
    input logic [1:0] fine,
    input logic [2:0] phase_window
);

  localparam int PHASES = 3;

  // No check waits for a reset, because the sampler holds no control state.
  // Each waits only until its own copies of the flops are filled.

  // Phase 0 is checked for equivalence with a second two-flop synchronizer
  // on clk, so level gains no flop, clock or input from phases 1 to 3
  logic       level_meta;
  logic       level_expected;
  logic [1:0] level_known = 2'b00;

  always @(posedge clk) begin
    level_meta     <= disc;
    level_expected <= level_meta;
    level_known    <= {level_known[0], 1'b1};
  end

  assert property (@(posedge clk) disable iff (!level_known[1]) level == level_expected)
  else $error("nbk_fine_sampler: level %b, two-flop synchronizer gives %b", level, level_expected);

  // Phases 1 to 3 get the same equivalence check, with a second synchronizer
  // on each phase and a flop on clk behind it. A stopped phase stops both
  // copies, so the check still holds then.
  logic [PHASES-1:0] window_expected;
  logic [PHASES-1:0] window_known = '0;

  for (genvar phase = 0; phase < PHASES; phase++) begin : g_phase
    logic       meta;
    logic       resolved;
    logic [1:0] known = 2'b00;

    always @(posedge clk_phase[phase]) begin
      meta     <= disc;
      resolved <= meta;
      known    <= {known[0], 1'b1};
    end

    always @(posedge clk) begin
      window_expected[phase] <= resolved;
      window_known[phase]    <= known[1];
    end

    assert property (@(posedge clk) disable iff (!window_known[phase])
        phase_window[phase] == window_expected[phase])
    else
      $error(
          "nbk_fine_sampler: phase %0d sample %b, expected %b",
          phase + 1,
          phase_window[phase],
          window_expected[phase]
      );
  end

  // Decode, with the samples in window order
  wire [3:0] window = {level, phase_window};

  assert property (@(posedge clk) !fine_enable |-> fine == 2'd0)
  else $error("nbk_fine_sampler: fine %0d while fine_enable is low", fine);

  assert property (@(posedge clk) fine_enable && fine == 2'd0 |-> window[0] || window == 4'b0000)
  else $error("nbk_fine_sampler: fine 0 for window %b", window);

  assert property (@(posedge clk) fine == 2'd1 |-> window[1:0] == 2'b10)
  else $error("nbk_fine_sampler: fine 1 for window %b", window);

  assert property (@(posedge clk) fine == 2'd2 |-> window[2:0] == 3'b100)
  else $error("nbk_fine_sampler: fine 2 for window %b", window);

  assert property (@(posedge clk) fine == 2'd3 |-> window == 4'b1000)
  else $error("nbk_fine_sampler: fine 3 for window %b", window);

endmodule

bind nbk_fine_sampler nbk_fine_sampler_checker u_fine_sampler_checker (
    .clk         (clk),
    .clk_phase   (clk_phase),
    .disc        (disc),
    .fine_enable (fine_enable),
    .level       (level),
    .fine        (fine),
    .phase_window(phase_window_reg)
);
