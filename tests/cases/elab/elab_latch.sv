// Deliberately faulty input for the elab check: an always_comb block that
// assigns its output on one branch only, so the output holds its value
// (a latch) while the enable is low.
module elab_latch (
    input  logic       enable,
    input  logic [7:0] data_in,
    output logic [7:0] data_out
);

  always_comb begin
    if (enable) begin
      data_out = data_in;
    end
  end

endmodule
