// snap-select mix channel: one output's three source values, their
// differences against the target, and the weighted sum with rounding, in two
// register ranks (R1 at the tick edge, the out register one clock later).
module ss_mix_channel
  import snap_select_pkg::*;
#(
    parameter  int unsigned N_INPUTS  = 8,
    parameter  int unsigned SAMPLE_W  = 24,
    parameter  int unsigned XFADE_LEN = 64,
    localparam int unsigned WEIGHT_W  = clog2_min1(XFADE_LEN)
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              sample_tick,
    input  logic                                              out_load,
    input  logic        [N_INPUTS*SAMPLE_W-1:0]               in_pcm,
    input  entry_t                                            code_target,
    input  entry_t      [    N_OTHER_SLOTS-1:0]               code_other,
    // Ignored at XFADE_LEN = 1, where every non-target weight is 0.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [    N_OTHER_SLOTS-1:0][WEIGHT_W-1:0] weight_other,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic signed [         SAMPLE_W-1:0]               out_sample
);

  // S = log2(L): the mix is divided by L with an arithmetic shift.
  localparam int unsigned SHIFT = $clog2(XFADE_LEN);
  localparam bit HAS_CROSSFADE = XFADE_LEN > 1;
  // A difference of two values in the sample range needs one bit more.
  localparam int unsigned DIFF_W = SAMPLE_W + 1;
  // Full precision for any R1 contents (|v*L| + 2*|d*w| < 2^(SAMPLE_W+SHIFT+2)),
  // so that an out-of-range mix shows as such instead of wrapping.
  localparam int unsigned SUM_W = SAMPLE_W + SHIFT + 3;
  localparam logic signed [SUM_W-1:0] ROUNDING = SUM_W'(XFADE_LEN / 2);
  localparam logic [SAMPLE_W-1:0] SAMPLE_MIN = {1'b1, {(SAMPLE_W - 1) {1'b0}}};
  // Every value of the three-bit select field; selects at or above
  // N_INPUTS read silence instead of an undefined input.
  localparam int unsigned N_SELECT_VALUES = 2 ** $bits(code_target.select);
  // Source order in the stage-A arrays: the target, then the other slots.
  localparam int unsigned SOURCE_TARGET = 0;
  localparam int unsigned SOURCE_OTHER_BASE = 1;

  // ---------------------------------------------------------------------------
  // Stage A (tick cycle): in_pcm pins to R1.
  //
  // value = operand + carry, with operand = 0 (mute), ~x (invert) or x, and
  // carry = 1 only for an inverted sample other than the most negative one:
  // ~x + 1 = -x, and ~MIN = MAX is the saturated negation. The negation is
  // thus folded into the adders below instead of being a carry chain of its
  // own in front of the subtraction. With -a = ~a + 1,
  //   v_other - v_target = op_other + ~op_target + carry_other + !carry_target,
  // two words and two bits: one carry-save level and one carry-propagate add
  // behind the select mux.
  // ---------------------------------------------------------------------------

  logic [N_SELECT_VALUES-1:0][SAMPLE_W-1:0] sample_by_select;
  logic [N_SELECT_VALUES-1:0]               min_by_select;

  // The most-negative test is made once per input, in parallel with the
  // select mux, rather than on each selected sample behind it.
  for (genvar select_value = 0; select_value < N_SELECT_VALUES; select_value++) begin : gen_input
    if (select_value < N_INPUTS) begin : gen_present
      assign sample_by_select[select_value] = in_pcm[select_value*SAMPLE_W+:SAMPLE_W];
      assign min_by_select[select_value]    = in_pcm[select_value*SAMPLE_W+:SAMPLE_W] == SAMPLE_MIN;
    end else begin : gen_absent
      assign sample_by_select[select_value] = '0;
      assign min_by_select[select_value]    = 1'b0;
    end
  end

  entry_t [N_SLOTS-1:0]             source_code;
  logic   [N_SLOTS-1:0][DIFF_W-1:0] source_operand;
  logic   [N_SLOTS-1:0]             source_carry;

  assign source_code = {code_other, code_target};

  for (genvar source = 0; source < N_SLOTS; source++) begin : gen_source
    logic [SAMPLE_W-1:0] selected_sample;
    logic                selected_is_min;

    assign selected_sample = sample_by_select[source_code[source].select];
    assign selected_is_min = min_by_select[source_code[source].select];

    always_comb begin
      if (source_code[source].mute) begin
        source_operand[source] = '0;
        source_carry[source]   = 1'b0;
      end else if (source_code[source].invert) begin
        source_operand[source] = ~{selected_sample[SAMPLE_W-1], selected_sample};
        source_carry[source]   = !selected_is_min;
      end else begin
        source_operand[source] = {selected_sample[SAMPLE_W-1], selected_sample};
        source_carry[source]   = 1'b0;
      end
    end
  end

  // The target value lies in the sample range, so SAMPLE_W bits add it exactly.
  logic [SAMPLE_W-1:0] target_value;

  assign target_value = source_operand[SOURCE_TARGET][SAMPLE_W-1:0]
                      + SAMPLE_W'(source_carry[SOURCE_TARGET]);

  // R1 is datapath: loaded at every tick edge and never reset; it reaches
  // out_pcm only through the out register, which is reset.
  logic signed [SAMPLE_W-1:0] r1_target;

  always_ff @(posedge clk) begin
    if (sample_tick) begin
      r1_target <= target_value;
    end
  end

  // Pre-shift sum; only bits SHIFT and up reach the output, the rest carry
  // into them or mark an overflow.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [SUM_W-1:0] pre_shift_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  if (HAS_CROSSFADE) begin : gen_crossfade
    logic [N_OTHER_SLOTS-1:0][  DIFF_W-1:0] other_diff;
    logic [N_OTHER_SLOTS-1:0][  DIFF_W-1:0] r1_diff;
    logic [N_OTHER_SLOTS-1:0][WEIGHT_W-1:0] r1_weight;

    for (genvar other = 0; other < N_OTHER_SLOTS; other++) begin : gen_diff
      assign other_diff[other] = source_operand[SOURCE_OTHER_BASE+other]
                               + ~source_operand[SOURCE_TARGET]
                               + DIFF_W'(source_carry[SOURCE_OTHER_BASE+other])
                               + DIFF_W'(!source_carry[SOURCE_TARGET]);
    end

    // The weights enter R1 with the sample they were mixed with, so each
    // sample sees one consistent set while crossfade control moves on.
    always_ff @(posedge clk) begin
      if (sample_tick) begin
        r1_diff   <= other_diff;
        r1_weight <= weight_other;
      end
    end

    // -------------------------------------------------------------------------
    // Stage B (the cycle after the tick): R1 to the out register.
    // (v_target << S) + d0*w0 + d1*w1 + L/2 as one expression, so that
    // synthesis builds a single carry-save tree over all partial products and
    // one carry-propagate add.
    // -------------------------------------------------------------------------

    // Each difference times its weight at the sum's width. A weight is
    // unsigned: a zero sign bit makes the product signed by unsigned. The
    // products feed only the sum, so synthesis merges them into its tree.
    logic signed [SUM_W-1:0] weighted_diff_0;
    logic signed [SUM_W-1:0] weighted_diff_1;

    assign weighted_diff_0 = SUM_W'($signed(r1_diff[0])) * SUM_W'($signed({1'b0, r1_weight[0]}));
    assign weighted_diff_1 = SUM_W'($signed(r1_diff[1])) * SUM_W'($signed({1'b0, r1_weight[1]}));

    assign pre_shift_sum = (SUM_W'(r1_target) <<< SHIFT) + weighted_diff_0 + weighted_diff_1 + ROUNDING;
  end else begin : gen_hard_cut
    // L = 1: the target alone is heard; no difference, weight or multiplier.
    assign pre_shift_sum = SUM_W'(r1_target);
  end

  // Out register: loads one clock after the tick edge. The shift is an
  // arithmetic one (floor); the range assertion shows that the result always
  // fits SAMPLE_W, so no saturation follows the mix.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_sample <= '0;
    end else if (out_load) begin
      out_sample <= pre_shift_sum[SHIFT+:SAMPLE_W];
    end
  end

endmodule
