// Deliberately faulty input for the elab check: a variable that drives an
// output but has no driver itself (an undriven, used net).
module elab_undriven_used (
    input  logic       clk,
    input  logic       rst_n,
    input  logic [7:0] data_in,
    output logic [7:0] data_out
);

  logic [7:0] offset;
  logic [7:0] data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_q <= '0;
    end else begin
      data_q <= data_in + offset;
    end
  end

  assign data_out = data_q;

endmodule
