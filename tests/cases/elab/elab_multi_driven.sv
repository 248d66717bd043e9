// Deliberately faulty input for the elab check: a net with two continuous
// assignments (a multiply driven net).
module elab_multi_driven (
    input  logic [7:0] data_a,
    input  logic [7:0] data_b,
    output wire  [7:0] data_out
);

  assign data_out = data_a;
  assign data_out = data_b;

endmodule
