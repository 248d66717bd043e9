// Assertions for ss_mix_channel: stage A loads R1 with the slot values and
// their differences, the mix never needs saturation, R1 and the out register
// load only on their strobes, and the inputs the channel relies on (legal
// selects, weights within L) hold at each tick edge.
module ss_mix_channel_checker
  import snap_select_pkg::*;
#(
    parameter  int unsigned N_INPUTS  = 8,
    parameter  int unsigned SAMPLE_W  = 24,
    parameter  int unsigned XFADE_LEN = 64,
    // Width of the unit's pre-shift sum.
    parameter  int unsigned SUM_W     = 32,
    localparam int unsigned WEIGHT_W  = clog2_min1(XFADE_LEN),
    localparam int unsigned DIFF_W    = SAMPLE_W + 1
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              sample_tick,
    input logic                                              out_load,
    input logic        [N_INPUTS*SAMPLE_W-1:0]               in_pcm,
    input entry_t                                            code_target,
    input entry_t      [    N_OTHER_SLOTS-1:0]               code_other,
    input logic        [    N_OTHER_SLOTS-1:0][WEIGHT_W-1:0] weight_other,
    input logic signed [         SAMPLE_W-1:0]               out_sample,
    input logic signed [         SAMPLE_W-1:0]               r1_target,
    input logic signed [            SUM_W-1:0]               pre_shift_sum
);

  // The sums whose arithmetic shift by log2(L) fits SAMPLE_W:
  // MIN*L .. MAX*L + L - 1.
  localparam logic signed [SUM_W-1:0] MIX_SCALE = SUM_W'(XFADE_LEN);
  localparam logic signed [SUM_W-1:0] SAMPLE_MIN_WIDE = -(SUM_W'(1) <<< (SAMPLE_W - 1));
  localparam logic signed [SUM_W-1:0] SAMPLE_MAX_WIDE = (SUM_W'(1) <<< (SAMPLE_W - 1)) - 1;
  localparam logic signed [SUM_W-1:0] SUM_LOWEST = SAMPLE_MIN_WIDE * MIX_SCALE;
  localparam logic signed [SUM_W-1:0] SUM_HIGHEST = SAMPLE_MAX_WIDE * MIX_SCALE + MIX_SCALE - 1;

  // The value of a source code for the samples on in_pcm: 0 if muted, else
  // the selected input, negated with saturation if inverted. A select at or
  // above N_INPUTS reads 0 here; a_select_in_range reports it.
  function automatic logic signed [SAMPLE_W-1:0] code_value(entry_t code,
                                                            logic [N_INPUTS*SAMPLE_W-1:0] samples);
    logic signed [SAMPLE_W-1:0] selected;
    selected = '0;
    for (int unsigned input_idx = 0; input_idx < N_INPUTS; input_idx++) begin
      if (32'(code.select) == input_idx) begin
        selected = samples[input_idx*SAMPLE_W+:SAMPLE_W];
      end
    end
    if (code.mute || 32'(code.select) >= N_INPUTS) begin
      return '0;
    end
    if (code.invert) begin
      return SAMPLE_W'(sat_neg(MAX_SAMPLE_W'(selected), SAMPLE_W));
    end
    return selected;
  endfunction

  // What R1 must hold after each tick edge, computed from the tick cycle's
  // codes and samples and kept in registers for the clock after it.
  logic                       tick_q;
  logic signed [SAMPLE_W-1:0] expected_target_q;
  logic signed [SAMPLE_W-1:0] target_value;

  assign target_value = code_value(code_target, in_pcm);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick_q            <= 1'b0;
      expected_target_q <= '0;
    end else begin
      tick_q <= sample_tick;
      if (sample_tick) begin
        expected_target_q <= target_value;
      end
    end
  end

  // verilog_format: off
  a_r1_target_value: assert property (@(posedge clk) disable iff (!rst_n)
      tick_q |-> r1_target == expected_target_q)
    else $error("ss_mix_channel: R1 target value %0d after the tick edge, expected %0d",
                r1_target, expected_target_q);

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
    // Each R1 difference: the other slot's value minus the target's.
    logic signed [DIFF_W-1:0] expected_diff_q[N_OTHER_SLOTS];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        expected_diff_q <= '{default: '0};
      end else if (sample_tick) begin
        for (int unsigned other = 0; other < N_OTHER_SLOTS; other++) begin
          expected_diff_q[other] <= DIFF_W'(code_value(code_other[other], in_pcm))
              - DIFF_W'(target_value);
        end
      end
    end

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

    for (genvar other = 0; other < N_OTHER_SLOTS; other++) begin : gen_other_slot
      a_r1_diff_value: assert property (@(posedge clk) disable iff (!rst_n)
          tick_q |-> $signed(gen_crossfade.r1_diff[other]) == expected_diff_q[other])
        else $error("ss_mix_channel: R1 difference of other slot %0d to the target is %0d,",
                    other, $signed(gen_crossfade.r1_diff[other]), " expected %0d",
                    expected_diff_q[other]);
    end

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
    .in_pcm       (in_pcm),
    .code_target  (code_target),
    .code_other   (code_other),
    .weight_other (weight_other),
    .out_sample   (out_sample),
    .r1_target    (r1_target),
    .pre_shift_sum(pre_shift_sum)
);
