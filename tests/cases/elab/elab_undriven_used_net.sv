// Deliberately faulty input for the elab check: a net that drives an output
// but has no driver itself (an undriven, used net).
module elab_undriven_used_net (
    input  logic [7:0] data_in,
    output logic [7:0] data_out
);

  wire [7:0] offset;

  assign data_out = data_in + offset;

endmodule
