// Deliberately faulty input for the elab check: an instance whose unread input
// port is left unconnected (an undriven, unused net inside the instance).
module elab_open_input (
    input  logic [7:0] data_in,
    output logic [7:0] data_out
);

  elab_spare_input u_spare_input (
      .data_in (data_in),
      .spare_in(),
      .data_out(data_out)
  );

endmodule
