// Deliberately faulty input for the elab check: a unit with an input port it
// never reads, for elab_open_input to leave unconnected.
module elab_spare_input (
    input  logic [7:0] data_in,
    input  logic [7:0] spare_in,
    output logic [7:0] data_out
);

  assign data_out = data_in;

endmodule
