// PRBS-7 (x^7 + x^6 + 1), eight sequence bits per step, first bit in data[7]
module nbk_prbs7 (
    input  wire [6:0] state,
    output wire [7:0] data,
    output wire [6:0] state_next
);

  localparam integer STEP_BITS = 8;

  reg     [6:0] lfsr;
  reg     [7:0] bits;
  reg           new_bit;
  integer       bit_index;

  // state[0] holds the newest bit, state[6] the one seven bits back
  always @* begin
    lfsr = state;
    bits = 8'h00;
    for (bit_index = STEP_BITS - 1; bit_index >= 0; bit_index = bit_index - 1) begin
      new_bit         = lfsr[6] ^ lfsr[5];
      bits[bit_index] = new_bit;
      lfsr            = {lfsr[5:0], new_bit};
    end
  end

  assign data       = bits;
  assign state_next = lfsr;

endmodule
