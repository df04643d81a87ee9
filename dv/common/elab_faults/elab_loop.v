// Planted fault: combinational loop through a lower module
// Expect: found logic loop
module elab_loop_stage (
    input  wire in_bit,
    input  wire flip,
    output wire out_bit
);

  assign out_bit = in_bit ^ flip;

endmodule

module elab_loop (
    input  wire flip,
    output wire looped
);

  wire stage_out;

  elab_loop_stage u_stage (
      .in_bit (stage_out),
      .flip   (flip),
      .out_bit(stage_out)
  );

  assign looped = stage_out;

endmodule
