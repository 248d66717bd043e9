// Deliberately faulty input for the elab check: an output that floats (high
// impedance) while its enable is low (a tristate net).
module elab_tristate (
    input  logic       enable,
    input  logic [7:0] data_in,
    output logic [7:0] data_out
);

  assign data_out = enable ? data_in : 'z;

endmodule
