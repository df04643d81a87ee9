// Planted fault: a wire that is read but never driven
// Expect: is used but has no driver
module elab_undriven (
    input  wire a,
    output wire y
);

  wire floating;

  assign y = a & floating;

endmodule
