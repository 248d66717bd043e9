// Flat-port test wrapper around ss_mix_bank: instantiates ss_mix_if and brings
// its members in as plain ports, so that a test can stand in for crossfade
// control.
module tb_ss_mix_bank
  import snap_select_pkg::*;
#(
    parameter  int unsigned N_INPUTS  = 8,
    parameter  int unsigned N_OUTPUTS = 16,
    parameter  int unsigned SAMPLE_W  = 24,
    parameter  int unsigned XFADE_LEN = 64,
    localparam int unsigned WEIGHT_W  = clog2_min1(XFADE_LEN)
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        sample_tick,
    input  logic [               N_INPUTS*SAMPLE_W-1:0] in_pcm,
    // ss_mix_if members, other slot m of output o at index o*N_OTHER_SLOTS + m
    input  logic [               N_OUTPUTS*ENTRY_W-1:0] code_target,
    input  logic [ N_OUTPUTS*N_OTHER_SLOTS*ENTRY_W-1:0] code_other,
    input  logic [N_OUTPUTS*N_OTHER_SLOTS*WEIGHT_W-1:0] weight_other,
    output logic [              N_OUTPUTS*SAMPLE_W-1:0] out_pcm,
    output logic                                        out_tick
);

  ss_mix_if #(
      .N_OUTPUTS(N_OUTPUTS),
      .XFADE_LEN(XFADE_LEN)
  ) mix_bus ();

  assign mix_bus.code_target  = code_target;
  assign mix_bus.code_other   = code_other;
  assign mix_bus.weight_other = weight_other;

  ss_mix_bank #(
      .N_INPUTS (N_INPUTS),
      .N_OUTPUTS(N_OUTPUTS),
      .SAMPLE_W (SAMPLE_W),
      .XFADE_LEN(XFADE_LEN)
  ) u_mix_bank (
      .clk        (clk),
      .rst_n      (rst_n),
      .sample_tick(sample_tick),
      .in_pcm     (in_pcm),
      .mix_bus    (mix_bus.mix),
      .out_pcm    (out_pcm),
      .out_tick   (out_tick)
  );

endmodule
