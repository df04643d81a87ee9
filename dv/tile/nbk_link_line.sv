`timescale 1ps / 1ps

// One direction of a serial link: transport delay, sample phase and bit flips
module nbk_link_line #(
  parameter int LINE = 0
) (
  input  logic clk,
  input  logic din,
  output logic dout
);
  import nbk_tile_pkg::*;

  logic delayed = 1'b0;
  logic flip = 1'b0;
  logic flip_placed = 1'b0;

  assign dout = line_cut[LINE] ? 1'b0 : delayed ^ flip ^ flip_placed;

  // Transport delay, read at every input change so that a step takes effect
  // while traffic flows. Transitions are at least 4 cycles apart, so a step
  // of one cycle can never reorder them.
  always @(din) begin
    automatic logic value = din;
    automatic longint delay_ps = longint'(line_cycles[LINE]) * CLK_PERIOD_PS + longint'(line_phase[LINE]);
    fork
      begin
        /* verilator lint_off ZERODLY */
        #(delay_ps);
        /* verilator lint_on ZERODLY */
        delayed <= value;
      end
    join_none
  end

  // Bit flips start at a bit boundary of the delayed stream and last one bit
  initial begin
    forever begin
      @(posedge clk);
      if (line_flips[LINE] > 0) begin
        @(delayed);
        flip <= 1'b1;
        $display("[%0t] line %0d: bit flipped", $time, LINE);
        #(NBK_CLOCKS_PER_BIT * CLK_PERIOD_PS);
        flip <= 1'b0;
        line_flips[LINE]--;
        line_flipped[LINE]++;
        repeat (line_flip_gap[LINE] * NBK_CLOCKS_PER_BIT) @(posedge clk);
      end
    end
  end

  // One placed flip: the bit that entered the line at edge line_flip_at, for
  // exactly one bit time at the output
  initial begin
    forever begin
      @(posedge clk);
      if (line_flip_at[LINE] > 0 && now_edge() >= line_flip_at[LINE]) begin
        automatic longint delay_ps = longint'(line_cycles[LINE]) * CLK_PERIOD_PS + longint'(line_phase[LINE]);
        line_flip_at[LINE] = 0;
        fork
          begin
            /* verilator lint_off ZERODLY */
            #(delay_ps);
            /* verilator lint_on ZERODLY */
            flip_placed = 1'b1;
            #(NBK_CLOCKS_PER_BIT * CLK_PERIOD_PS);
            flip_placed = 1'b0;
            line_flipped[LINE]++;
          end
        join_none
      end
    end
  end

endmodule
