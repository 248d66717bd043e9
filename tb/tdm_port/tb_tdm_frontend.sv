// Flat-port test wrapper of tdm_bclk_frontend: the bit-clock interface is
// instantiated here, its front-end members are outputs and the framer's run
// level (monitor) is an input that the testbench plays.
module tb_tdm_frontend
  import tdm_port_pkg::*;
#(
    parameter int unsigned LINES = RX_LINES
) (
    input  logic             clk,
    input  logic             rst_n,
    // TDM pins, asynchronous to clk
    input  logic             bclk,
    input  logic [LINES-1:0] lines_in,
    // tdm_bclk_if
    input  logic             monitor,
    output logic             bclk_rise,
    output logic             bclk_fall,
    output logic [LINES-1:0] lines,
    output logic             timeout
);

  tdm_bclk_if #(.LINES(LINES)) bclk_bus ();

  assign bclk_bus.monitor = monitor;
  assign bclk_rise        = bclk_bus.bclk_rise;
  assign bclk_fall        = bclk_bus.bclk_fall;
  assign lines            = bclk_bus.lines;
  assign timeout          = bclk_bus.timeout;

  tdm_bclk_frontend #(
      .LINES(LINES)
  ) u_frontend (
      .clk     (clk),
      .rst_n   (rst_n),
      .bclk    (bclk),
      .lines_in(lines_in),
      .bclk_bus(bclk_bus.frontend)
  );

endmodule
