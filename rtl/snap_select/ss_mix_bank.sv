// snap-select mix bank: N_OUTPUTS mix channels on the shared inputs, and the
// tick delay that loads their out registers and marks a new out_pcm.
module ss_mix_bank #(
    parameter int unsigned N_INPUTS  = 8,
    parameter int unsigned N_OUTPUTS = 16,
    parameter int unsigned SAMPLE_W  = 24,
    parameter int unsigned XFADE_LEN = 64
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  sample_tick,
    input  logic         [ N_INPUTS*SAMPLE_W-1:0] in_pcm,
           ss_mix_if.mix                          mix_bus,
    output logic         [N_OUTPUTS*SAMPLE_W-1:0] out_pcm,
    output logic                                  out_tick
);

  // out_load: the tick delayed by one clock, when R1 holds the new sample
  // and the out registers take its mix. out_tick: one clock later, the first
  // cycle that shows it. Both are reset, so that the out registers load only
  // after a tick seen out of reset.
  logic out_load;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_load <= 1'b0;
      out_tick <= 1'b0;
    end else begin
      out_load <= sample_tick;
      out_tick <= out_load;
    end
  end

  for (genvar output_index = 0; output_index < N_OUTPUTS; output_index++) begin : gen_channel
    ss_mix_channel #(
        .N_INPUTS (N_INPUTS),
        .SAMPLE_W (SAMPLE_W),
        .XFADE_LEN(XFADE_LEN)
    ) u_channel (
        .clk         (clk),
        .rst_n       (rst_n),
        .sample_tick (sample_tick),
        .out_load    (out_load),
        .in_pcm      (in_pcm),
        .code_target (mix_bus.code_target[output_index]),
        .code_other  (mix_bus.code_other[output_index]),
        .weight_other(mix_bus.weight_other[output_index]),
        .out_sample  (out_pcm[output_index*SAMPLE_W+:SAMPLE_W])
    );
  end

endmodule
