// Gate-level check of the synthesized nbk_chip
`timescale 1ns / 1ps

module nbk_chip_gl_tb;

  parameter integer CHANNELS = 8;
  parameter integer RESET_CYCLES = 16;
  parameter integer RUN_CYCLES = 1600;

  localparam integer PORTS = 4;
  localparam integer BIT_CYCLES = 4;
  localparam [9:0] COMMA_MINUS = 10'b0011111010;
  localparam [9:0] COMMA_PLUS = 10'b1100000101;
  localparam integer MIN_COMMAS = 20;

  reg                   clk;
  reg                   rst_n;
  reg  [  CHANNELS-1:0] disc;
  reg  [  CHANNELS-1:0] adc_done;
  reg  [CHANNELS*8-1:0] adc_code;
  reg  [     PORTS-1:0] link_rx;
  wire [  CHANNELS-1:0] adc_start;
  wire [     PORTS-1:0] link_tx;
  wire [  CHANNELS-1:0] fe_channel_enable;
  wire [CHANNELS*4-1:0] fe_threshold_trim;
  wire [           7:0] fe_test_pulse_level;

  nbk_chip dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .disc               (disc),
      .adc_start          (adc_start),
      .adc_done           (adc_done),
      .adc_code           (adc_code),
      .link_rx            (link_rx),
      .link_tx            (link_tx),
      .fe_channel_enable  (fe_channel_enable),
      .fe_threshold_trim  (fe_threshold_trim),
      .fe_test_pulse_level(fe_test_pulse_level)
  );

  initial clk = 1'b0;
  always #7.8125 clk = ~clk;

  // Each port hears its own transmitter one cycle later, as from an idle
  // neighbour
  always @(posedge clk) link_rx <= link_tx;

  integer errors = 0;
  integer cycle = 0;
  reg     out_of_reset = 1'b0;

  always @(posedge clk) begin
    if (out_of_reset) begin
      cycle <= cycle + 1;
    end
  end

  // Outputs known after reset
  wire [CHANNELS*6+PORTS+7:0] outputs = {
    adc_start, link_tx, fe_channel_enable, fe_threshold_trim, fe_test_pulse_level
  };

  always @(negedge clk) begin
    if (out_of_reset && ^outputs === 1'bx) begin
      errors = errors + 1;
      if (errors <= 10) begin
        $display(
            "ERROR cycle %0d: unknown output adc_start=%b link_tx=%b enable=%b trim=%h level=%h",
            cycle, adc_start, link_tx, fe_channel_enable, fe_threshold_trim, fe_test_pulse_level);
      end
    end
  end

  // Reset values
  // No command reaches the chip and no discriminator fires, so the front-end
  // outputs keep the register reset values and no conversion starts.
  always @(negedge clk) begin
    if (out_of_reset && (adc_start !== {CHANNELS{1'b0}} ||
                         fe_channel_enable !== {CHANNELS{1'b1}} ||
                         fe_threshold_trim !== {CHANNELS * 4{1'b0}} ||
                         fe_test_pulse_level !== 8'h00)) begin
      errors = errors + 1;
      if (errors <= 10) begin
        $display(
            "ERROR cycle %0d: output off its reset value adc_start=%b enable=%b trim=%h level=%h",
            cycle, adc_start, fe_channel_enable, fe_threshold_trim, fe_test_pulse_level);
      end
    end
  end

  // Serial receivers
  // A line bit holds for four cycles. Each port is sampled two cycles after
  // its first change, shifted in bit a first, and counted as aligned once a
  // comma ends in the shift register.
  reg     [9:0] shift    [0:PORTS-1];
  reg           last_bit [0:PORTS-1];
  integer       phase    [0:PORTS-1];
  integer       bit_pos  [0:PORTS-1];
  integer       commas   [0:PORTS-1];
  integer       symbols  [0:PORTS-1];
  integer       bad      [0:PORTS-1];
  integer       disparity[0:PORTS-1];
  integer       ones;
  integer       port;
  integer       index;

  initial begin
    for (port = 0; port < PORTS; port = port + 1) begin
      shift[port]     = 10'd0;
      last_bit[port]  = 1'bx;
      phase[port]     = -1;
      bit_pos[port]   = -1;
      commas[port]    = 0;
      symbols[port]   = 0;
      bad[port]       = 0;
      disparity[port] = 0;
    end
  end

  always @(posedge clk) begin
    if (out_of_reset) begin
      for (port = 0; port < PORTS; port = port + 1) begin
        if (phase[port] < 0 && last_bit[port] !== 1'bx && link_tx[port] !== last_bit[port]) begin
          phase[port] = (cycle + 2) % BIT_CYCLES;
        end
        last_bit[port] = link_tx[port];

        if (phase[port] >= 0 && cycle % BIT_CYCLES == phase[port]) begin
          shift[port] = {shift[port][8:0], link_tx[port]};
          if (bit_pos[port] < 0) begin
            if (shift[port] == COMMA_MINUS || shift[port] == COMMA_PLUS) begin
              bit_pos[port] = 0;
              check_symbol(port);
            end
          end else begin
            bit_pos[port] = bit_pos[port] + 1;
            if (bit_pos[port] == 10) begin
              bit_pos[port] = 0;
              check_symbol(port);
            end
          end
        end
      end
    end
  end

  // Running disparity rule of IEEE 802.3 clause 36 on one aligned symbol
  task check_symbol;
    input integer which;
    begin
      ones = 0;
      for (index = 0; index < 10; index = index + 1) begin
        ones = ones + shift[which][index];
      end
      symbols[which] = symbols[which] + 1;
      if (shift[which] == COMMA_MINUS || shift[which] == COMMA_PLUS) begin
        commas[which] = commas[which] + 1;
      end
      if (ones == 6 && disparity[which] <= 0) begin
        disparity[which] = 1;
      end else if (ones == 4 && disparity[which] >= 0) begin
        disparity[which] = -1;
      end else if (ones != 5) begin
        bad[which] = bad[which] + 1;
        $display("ERROR port %0d: symbol %b breaks the running disparity", which, shift[which]);
      end
    end
  endtask

  initial begin
    rst_n    = 1'b0;
    disc     = {CHANNELS{1'b0}};
    adc_done = {CHANNELS{1'b0}};
    adc_code = {CHANNELS * 8{1'b0}};
    link_rx  = {PORTS{1'b0}};

    repeat (RESET_CYCLES) @(posedge clk);

    // In reset every output is known and the lines and conversion starts
    // are low
    @(negedge clk);
    if (^outputs === 1'bx || link_tx !== {PORTS{1'b0}} || adc_start !== {CHANNELS{1'b0}}) begin
      errors = errors + 1;
      $display("ERROR in reset: adc_start=%b link_tx=%b enable=%b trim=%h level=%h", adc_start,
               link_tx, fe_channel_enable, fe_threshold_trim, fe_test_pulse_level);
    end
    rst_n = 1'b1;

    // The reset synchronizer and the registered outputs need a few edges
    repeat (4) @(posedge clk);
    out_of_reset = 1'b1;

    repeat (RUN_CYCLES) @(posedge clk);

    for (port = 0; port < PORTS; port = port + 1) begin
      $display("port %0d: %0d symbols, %0d commas, %0d disparity errors", port, symbols[port],
               commas[port], bad[port]);
      if (commas[port] < MIN_COMMAS || bad[port] != 0) begin
        errors = errors + 1;
        $display("ERROR port %0d: no clean idle stream on link_tx", port);
      end
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
