// Planted fault: one wire driven from two places
// Expect: multiple conflicting drivers
module elab_multidriven (
    input  wire a,
    input  wire b,
    output wire y
);

  wire shared;

  assign shared = a;
  assign shared = b;
  assign y      = shared;

endmodule
