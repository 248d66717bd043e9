// Deliberately faulty input for the elab check: two continuous assignments
// that feed each other with no register between them (a combinational loop).
module elab_comb_loop (
    input  logic [7:0] data_in,
    output logic [7:0] data_out
);

  logic [7:0] loop_a;
  logic [7:0] loop_b;

  assign loop_a   = data_in ^ loop_b;
  assign loop_b   = loop_a + 8'd1;
  assign data_out = loop_b;

endmodule
