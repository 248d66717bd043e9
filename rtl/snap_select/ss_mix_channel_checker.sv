// Assertions for ss_mix_channel: the mix never needs saturation, R1 and the
// out register load only on their strobes, and the inputs the channel relies
// on (legal selects, weights within L) hold at each tick edge.
module ss_mix_channel_checker
  import snap_select_pkg::*;
#(
    parameter  int unsigned N_INPUTS  = 8,
    parameter  int unsigned SAMPLE_W  = 24,
    parameter  int unsigned XFADE_LEN = 64,
    // Width of the unit's pre-shift sum.
    parameter  int unsigned SUM_W     = 32,
    localparam int unsigned WEIGHT_W  = clog2_min1(XFADE_LEN)
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          sample_tick,
    input logic                                          out_load,
    // Only the select and mute fields are checked.
    input entry_t                                        code_target,
    input entry_t      [N_OTHER_SLOTS-1:0]               code_other,
    input logic        [N_OTHER_SLOTS-1:0][WEIGHT_W-1:0] weight_other,
    input logic signed [     SAMPLE_W-1:0]               out_sample,
    input logic signed [     SAMPLE_W-1:0]               r1_target,
    input logic signed [        SUM_W-1:0]               pre_shift_sum
);

  // The sums whose arithmetic shift by log2(L) fits SAMPLE_W:
  // MIN*L .. MAX*L + L - 1.
  localparam logic signed [SUM_W-1:0] MIX_SCALE = SUM_W'(XFADE_LEN);
  localparam logic signed [SUM_W-1:0] SAMPLE_MIN_WIDE = -(SUM_W'(1) <<< (SAMPLE_W - 1));
  localparam logic signed [SUM_W-1:0] SAMPLE_MAX_WIDE = (SUM_W'(1) <<< (SAMPLE_W - 1)) - 1;
  localparam logic signed [SUM_W-1:0] SUM_LOWEST = SAMPLE_MIN_WIDE * MIX_SCALE;
  localparam logic signed [SUM_W-1:0] SUM_HIGHEST = SAMPLE_MAX_WIDE * MIX_SCALE + MIX_SCALE - 1;

  // verilog_format: off
  // Convex weights keep the mix within the sample range, so the out register
  // takes it without saturation.
  a_sum_in_range: assert property (@(posedge clk) disable iff (!rst_n)
      out_load |-> (pre_shift_sum >= SUM_LOWEST) && (pre_shift_sum <= SUM_HIGHEST))
    else $error("ss_mix_channel: pre-shift sum %0d outside %0d .. %0d", pre_shift_sum,
                SUM_LOWEST, SUM_HIGHEST);

  // The out register loads one clock after a tick edge seen out of reset.
  a_out_load_after_tick: assert property (@(posedge clk) disable iff (!rst_n)
      out_load |-> $past(sample_tick) && $past(rst_n))
    else $error("ss_mix_channel: out_load without a tick on the previous clock");

  a_r1_target_loads_on_tick: assert property (@(posedge clk) disable iff (!rst_n)
      !sample_tick |=> $stable(r1_target))
    else $error("ss_mix_channel: R1 target value changed without a tick");

  a_out_loads_on_strobe: assert property (@(posedge clk) disable iff (!rst_n)
      !out_load |=> $stable(out_sample))
    else $error("ss_mix_channel: out_sample changed without out_load");

  a_out_reset: assert property (@(posedge clk)
      !rst_n |=> out_sample == '0)
    else $error("ss_mix_channel: out_sample not 0 after reset");

  // An unmuted code names an existing input; a muted one reads no input.
  a_select_in_range: assert property (@(posedge clk) disable iff (!rst_n)
      sample_tick |-> (code_target.mute || 32'(code_target.select) < N_INPUTS)
                   && (code_other[0].mute || 32'(code_other[0].select) < N_INPUTS)
                   && (code_other[1].mute || 32'(code_other[1].select) < N_INPUTS))
    else $error("ss_mix_channel: unmuted code selects an input at or above N_INPUTS");

  if (XFADE_LEN > 1) begin : gen_crossfade_checks
    // The target weight is L minus the others, so they may not exceed L.
    a_weights_within_scale: assert property (@(posedge clk) disable iff (!rst_n)
        sample_tick |-> 32'(weight_other[0]) + 32'(weight_other[1]) <= XFADE_LEN)
      else $error("ss_mix_channel: non-target weights %0d + %0d exceed %0d", weight_other[0],
                  weight_other[1], XFADE_LEN);

    // R1 differences and weights exist only in the unit's crossfade datapath
    // (gen_crossfade), which a bind port could not name at XFADE_LEN = 1, so
    // they are reached by an upward name from the bound instance.
    a_r1_diff_loads_on_tick: assert property (@(posedge clk) disable iff (!rst_n)
        !sample_tick |=> $stable(gen_crossfade.r1_diff))
      else $error("ss_mix_channel: R1 differences changed without a tick");

    a_r1_weight_loads_on_tick: assert property (@(posedge clk) disable iff (!rst_n)
        !sample_tick |=> $stable(gen_crossfade.r1_weight))
      else $error("ss_mix_channel: R1 weights changed without a tick");
  end else begin : gen_hard_cut_checks
    // A hard cut has no non-target weight.
    a_weights_zero: assert property (@(posedge clk) disable iff (!rst_n)
        sample_tick |-> weight_other == '0)
      else $error("ss_mix_channel: non-zero weight with XFADE_LEN = 1");
  end
  // verilog_format: on

endmodule

bind ss_mix_channel ss_mix_channel_checker #(
    .N_INPUTS (N_INPUTS),
    .SAMPLE_W (SAMPLE_W),
    .XFADE_LEN(XFADE_LEN),
    .SUM_W    (SUM_W)
) u_ss_mix_channel_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .sample_tick  (sample_tick),
    .out_load     (out_load),
    .code_target  (code_target),
    .code_other   (code_other),
    .weight_other (weight_other),
    .out_sample   (out_sample),
    .r1_target    (r1_target),
    .pre_shift_sum(pre_shift_sum)
);
