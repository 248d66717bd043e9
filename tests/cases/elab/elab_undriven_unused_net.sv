// Deliberately faulty input for the elab check: a net that nothing drives and
// nothing reads (an undriven, unused net), beside a clean register.
module elab_undriven_unused_net (
    input  logic       clk,
    input  logic       rst_n,
    input  logic [7:0] data_in,
    output logic [7:0] data_out
);

  wire  [7:0] spare;
  logic [7:0] data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_q <= '0;
    end else begin
      data_q <= data_in;
    end
  end

  assign data_out = data_q;

endmodule
