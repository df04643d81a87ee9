// The older of two wrap-aware times, either of which may be absent
module nbk_matcher_oldest (
    a_valid,
    a,
    b_valid,
    b,
    y_valid,
    y
);

  // Shared constants, most of them unused here
  // verilator lint_off UNUSEDPARAM
  `include "nbk_defs.vh"
  // verilator lint_on UNUSEDPARAM

  input wire a_valid;
  input wire [NBK_TIME_W-1:0] a;
  input wire b_valid;
  input wire [NBK_TIME_W-1:0] b;
  output wire y_valid;
  output wire [NBK_TIME_W-1:0] y;

  wire [NBK_TIME_W-1:0] b_after_a = b - a;
  wire                  take_b = b_valid && (!a_valid || b_after_a[NBK_TIME_W-1]);

  assign y_valid = a_valid || b_valid;
  assign y       = take_b ? b : a;

endmodule
