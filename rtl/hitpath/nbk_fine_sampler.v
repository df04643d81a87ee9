// Discriminator sampler of one channel, with fine time. Phase 0 is the plain
// two-flop synchronizer on clk and alone drives level, so a hit edge never
// depends on the other phases. Phases 1 to 3 each sample disc through a
// two-flop synchronizer on their own clock, and one flop on clk brings the
// three samples in line with level as one window of four. fine is the
// position of the first high sample of that window.
module nbk_fine_sampler (
    clk,
    rst,
    clk_phase,
    disc,
    fine_enable,
    level,
    fine
);

  localparam integer PHASES = 3;
  localparam integer SAMPLES = PHASES + 1;
  localparam integer FINE_W = 2;

  input wire clk;
  // No flop here holds control state, so rst goes unused
  // verilator lint_off UNUSEDSIGNAL
  input wire rst;
  // verilator lint_on UNUSEDSIGNAL
  input wire [PHASES-1:0] clk_phase;
  input wire disc;
  input wire fine_enable;
  output wire level;
  output wire [FINE_W-1:0] fine;

  // Phase 0
  nbk_sync_2ff #(
      .WIDTH(1)
  ) disc_sync_2ff (
      .clk     (clk),
      .async_in(disc),
      .sync_out(level)
  );

  // Phases 1 to 3
  wire [PHASES-1:0] phase_resolved;
  reg  [PHASES-1:0] phase_window_reg;

  genvar phase;
  generate
    for (phase = 0; phase < PHASES; phase = phase + 1) begin : g_phase
      nbk_sync_2ff #(
          .WIDTH(1)
      ) phase_sync_2ff (
          .clk     (clk_phase[phase]),
          .async_in(disc),
          .sync_out(phase_resolved[phase])
      );
    end
  endgenerate

  // The path from each resolving flop to these is a timed crossing of a
  // quarter period or more, so it must not be cut in the constraints.
  always @(posedge clk) begin
    phase_window_reg <= phase_resolved;
  end

  // Decode
  wire    [SAMPLES-1:0] window = {level, phase_window_reg};
  reg     [ FINE_W-1:0] first_high;
  integer               position;

  // The scan runs from the last sample down, so the earliest high one is
  // assigned last and wins
  always @* begin
    first_high = {FINE_W{1'b0}};
    for (position = SAMPLES - 1; position >= 0; position = position - 1) begin
      if (window[position]) begin
        first_high = position[FINE_W-1:0];
      end
    end
  end

  assign fine = fine_enable ? first_high : {FINE_W{1'b0}};

endmodule
