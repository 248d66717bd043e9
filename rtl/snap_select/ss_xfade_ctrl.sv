// snap-select crossfade control: per output, three source slots with their
// weights, the target slot and the ramp position, all moved at sample tick
// edges; presents each output's codes and weights for the next sample.
module ss_xfade_ctrl
  import snap_select_pkg::*;
#(
    parameter int unsigned N_OUTPUTS = 16,
    parameter int unsigned XFADE_LEN = 64
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              sample_tick,
           ss_commit_if.xfade commit_bus,
           ss_mix_if.xfade    mix_bus,
    output logic              xfade_active
);

  localparam int unsigned RAMP_LEN = XFADE_LEN;
  localparam int unsigned RAMP_SHIFT = $clog2(XFADE_LEN);
  // Width of a fading slot's weight on the mix bus (always below L).
  localparam int unsigned WEIGHT_W = clog2_min1(XFADE_LEN);
  // A slot weight spans 0 .. L and the ramp position 1 .. L: one bit more.
  localparam int unsigned SLOT_WEIGHT_W = RAMP_SHIFT + 1;
  localparam int unsigned RAMP_STEP_W = RAMP_SHIFT + 1;
  localparam logic [SLOT_WEIGHT_W-1:0] FULL_WEIGHT = SLOT_WEIGHT_W'(RAMP_LEN);
  localparam logic [RAMP_STEP_W-1:0] FIRST_STEP = RAMP_STEP_W'(1);
  localparam logic [RAMP_STEP_W-1:0] LAST_STEP = RAMP_STEP_W'(RAMP_LEN);
  localparam logic [SLOT_IDX_W-1:0] RESET_TARGET_SLOT = SLOT_IDX_W'(0);

  // Slot state of every output in slot order, the source of the mix bus.
  entry_t [N_OUTPUTS-1:0][      N_SLOTS-1:0]                    slot_code;
  logic   [N_OUTPUTS-1:0][      N_SLOTS-1:0][SLOT_WEIGHT_W-1:0] slot_weight;
  logic   [N_OUTPUTS-1:0][   SLOT_IDX_W-1:0]                    target_slot;
  // Ramp step j of the weights held for the next sample; L when at rest.
  logic   [N_OUTPUTS-1:0][  RAMP_STEP_W-1:0]                    ramp_step;

  entry_t [N_OUTPUTS-1:0]                                       mix_code_target;
  entry_t [N_OUTPUTS-1:0][N_OTHER_SLOTS-1:0]                    mix_code_other;
  logic   [N_OUTPUTS-1:0][N_OTHER_SLOTS-1:0][     WEIGHT_W-1:0] mix_weight_other;

  // Slot number of the rank-th non-target slot, counting in increasing slot number.
  function automatic logic [SLOT_IDX_W-1:0] other_slot(logic [SLOT_IDX_W-1:0] target,
                                                       logic [SLOT_IDX_W-1:0] rank);
    return (rank >= target) ? rank + SLOT_IDX_W'(1) : rank;
  endfunction

  if (XFADE_LEN > 1) begin : gen_ramp
    // Running numerator a_k * (L - j) + L/2 of a fading slot; below L*L from step 1 on.
    localparam int unsigned NUMERATOR_W = 2 * RAMP_SHIFT;
    // Start numerator a_k * (L - 1) + L/2, formed before truncation with room for a_k * L.
    localparam int unsigned START_SUM_W = NUMERATOR_W + 1;
    // Sum of the three fading weights of one output, with room for the carry.
    localparam int unsigned FADE_SUM_W = SLOT_WEIGHT_W + 1;
    localparam logic [NUMERATOR_W-1:0] HALF_LEN = NUMERATOR_W'(RAMP_LEN / 2);
    // From this step on, one more advance reaches the last step and ends the ramp.
    localparam logic [RAMP_STEP_W-1:0] FINAL_ADVANCE_STEP = RAMP_STEP_W'(RAMP_LEN - 1);

    // Per output, from registers only: the code in force after the next tick
    // differs from the target's, and a ramp advance would still leave the output mid-ramp.
    logic [N_OUTPUTS-1:0] source_changed;
    logic [N_OUTPUTS-1:0] ramp_continues;
    logic                 xfade_active_q;

    for (genvar output_idx = 0; output_idx < N_OUTPUTS; output_idx++) begin : gen_output
      entry_t [      N_SLOTS-1:0]                    code_q;
      logic   [      N_SLOTS-1:0][SLOT_WEIGHT_W-1:0] weight_q;
      // a_k of the running ramp: a fading slot's start weight, which is also the
      // drop of its numerator per step; 0 for the target, whose numerator stays L/2.
      logic   [      N_SLOTS-1:0][SLOT_WEIGHT_W-1:0] fade_rate_q;
      logic   [      N_SLOTS-1:0][  NUMERATOR_W-1:0] numerator_q;
      logic   [   SLOT_IDX_W-1:0]                    target_q;
      logic   [  RAMP_STEP_W-1:0]                    step_q;

      entry_t                                        new_code;
      logic   [      N_SLOTS-1:0]                    holds_new_code;
      logic   [      N_SLOTS-1:0]                    weight_is_zero;
      // lighter[i][k]: slot i carries less weight than slot k.
      logic   [      N_SLOTS-1:0][      N_SLOTS-1:0] lighter;
      logic   [      N_SLOTS-1:0]                    is_lightest;
      logic   [      N_SLOTS-1:0]                    is_heaviest_other;
      logic   [      N_SLOTS-1:0]                    first_holding;
      logic   [      N_SLOTS-1:0]                    first_zero;
      logic                                          evict;
      logic   [SLOT_WEIGHT_W-1:0]                    lightest_weight;

      // Candidate state for a ramp that starts at this tick edge.
      logic   [      N_SLOTS-1:0]                    start_is_target;
      logic   [   SLOT_IDX_W-1:0]                    start_target;
      logic   [      N_SLOTS-1:0][SLOT_WEIGHT_W-1:0] start_rate;
      logic   [      N_SLOTS-1:0][  START_SUM_W-1:0] start_sum;
      logic   [      N_SLOTS-1:0][  NUMERATOR_W-1:0] start_numerator;
      logic   [   FADE_SUM_W-1:0]                    start_fade_total;
      logic   [      N_SLOTS-1:0][SLOT_WEIGHT_W-1:0] start_weight;

      // Candidate state for one step of the running ramp.
      logic   [      N_SLOTS-1:0][  NUMERATOR_W-1:0] advance_numerator;
      logic   [   FADE_SUM_W-1:0]                    advance_fade_total;
      logic   [      N_SLOTS-1:0][SLOT_WEIGHT_W-1:0] advance_weight;

      logic                                          ramp_start;
      logic                                          ramp_advance;

      // Target choice: the slot holding the new code, else a silent slot, else
      // eviction of the lightest, each time the lowest slot number first. The
      // new code is that of the entry in force after the next tick: the shadow's
      // while a take is pending, else the active table's. pending is a register,
      // so the whole choice settles from registers and the tick only loads it.
      always_comb begin
        new_code = entry_to_code(commit_bus.pending ? commit_bus.shadow_entry[output_idx]
                                                    : commit_bus.active_entry[output_idx]);
        for (int unsigned slot = 0; slot < N_SLOTS; slot++) begin
          holds_new_code[slot] = (code_q[slot] == new_code);
          weight_is_zero[slot] = (weight_q[slot] == '0);
          for (int unsigned other = 0; other < N_SLOTS; other++) begin
            lighter[slot][other] = (weight_q[slot] < weight_q[other]);
          end
        end
        // Ties go to the lower slot number: a slot is lightest when every lower
        // slot is heavier and no higher slot is lighter.
        for (int unsigned slot = 0; slot < N_SLOTS; slot++) begin
          is_lightest[slot] = 1'b1;
          for (int unsigned other = 0; other < N_SLOTS; other++) begin
            if (other < slot && !lighter[slot][other]) begin
              is_lightest[slot] = 1'b0;
            end
            if (other > slot && lighter[other][slot]) begin
              is_lightest[slot] = 1'b0;
            end
          end
        end
        // The heavier of the two slots that are not the lightest, again lower number first.
        for (int unsigned slot = 0; slot < N_SLOTS; slot++) begin
          is_heaviest_other[slot] = !is_lightest[slot];
          for (int unsigned other = 0; other < N_SLOTS; other++) begin
            if (other != slot && !is_lightest[other]) begin
              if (other < slot && !lighter[other][slot]) begin
                is_heaviest_other[slot] = 1'b0;
              end
              if (other > slot && lighter[slot][other]) begin
                is_heaviest_other[slot] = 1'b0;
              end
            end
          end
        end
        first_holding = holds_new_code & ~(holds_new_code - N_SLOTS'(1));
        first_zero = weight_is_zero & ~(weight_is_zero - N_SLOTS'(1));
        evict = (holds_new_code == '0) && (weight_is_zero == '0);
        if (holds_new_code != '0) begin
          start_is_target = first_holding;
        end else if (weight_is_zero != '0) begin
          start_is_target = first_zero;
        end else begin
          start_is_target = is_lightest;
        end
        start_target = '0;
        lightest_weight = '0;
        for (int unsigned slot = 0; slot < N_SLOTS; slot++) begin
          if (start_is_target[slot]) begin
            start_target = SLOT_IDX_W'(slot);
          end
          if (is_lightest[slot]) begin
            lightest_weight = weight_q[slot];
          end
        end
      end

      // Start weights a_k and the step-1 weights. On eviction the lightest slot's
      // weight moves to the heaviest of the other two before the ramp begins.
      always_comb begin
        for (int unsigned slot = 0; slot < N_SLOTS; slot++) begin
          if (start_is_target[slot]) begin
            start_rate[slot] = '0;
          end else if (evict && is_heaviest_other[slot]) begin
            start_rate[slot] = weight_q[slot] + lightest_weight;
          end else begin
            start_rate[slot] = weight_q[slot];
          end
          // a_k * (L - 1) + L/2 as a shift and a subtraction.
          start_sum[slot] = (START_SUM_W'(start_rate[slot]) << RAMP_SHIFT)
              - START_SUM_W'(start_rate[slot]) + START_SUM_W'(HALF_LEN);
          start_numerator[slot] = start_sum[slot][NUMERATOR_W-1:0];
        end
        start_fade_total = '0;
        for (int unsigned slot = 0; slot < N_SLOTS; slot++) begin
          start_fade_total = start_fade_total
              + FADE_SUM_W'(start_numerator[slot][NUMERATOR_W-1:RAMP_SHIFT]);
        end
        for (int unsigned slot = 0; slot < N_SLOTS; slot++) begin
          if (start_is_target[slot]) begin
            start_weight[slot] = SLOT_WEIGHT_W'(FADE_SUM_W'(RAMP_LEN) - start_fade_total);
          end else begin
            start_weight[slot] = SLOT_WEIGHT_W'(start_numerator[slot][NUMERATOR_W-1:RAMP_SHIFT]);
          end
        end
      end

      // One step: every numerator drops by its rate, the target takes the remainder.
      always_comb begin
        for (int unsigned slot = 0; slot < N_SLOTS; slot++) begin
          advance_numerator[slot] = numerator_q[slot] - NUMERATOR_W'(fade_rate_q[slot]);
        end
        advance_fade_total = '0;
        for (int unsigned slot = 0; slot < N_SLOTS; slot++) begin
          advance_fade_total = advance_fade_total
              + FADE_SUM_W'(advance_numerator[slot][NUMERATOR_W-1:RAMP_SHIFT]);
        end
        for (int unsigned slot = 0; slot < N_SLOTS; slot++) begin
          if (target_q == SLOT_IDX_W'(slot)) begin
            advance_weight[slot] = SLOT_WEIGHT_W'(FADE_SUM_W'(RAMP_LEN) - advance_fade_total);
          end else begin
            advance_weight[slot] = SLOT_WEIGHT_W'(
                advance_numerator[slot][NUMERATOR_W-1:RAMP_SHIFT]);
          end
        end
      end

      assign source_changed[output_idx] = !holds_new_code[target_q];
      assign ramp_continues[output_idx] = (ramp_step[output_idx] < FINAL_ADVANCE_STEP);
      // The tick only chooses between the precomputed candidates.
      assign ramp_start = sample_tick && source_changed[output_idx];
      assign ramp_advance = sample_tick && (step_q != LAST_STEP);

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          for (int unsigned slot = 0; slot < N_SLOTS; slot++) begin
            code_q[slot] <= CODE_SILENCE;
            weight_q[slot] <= (SLOT_IDX_W'(slot) == RESET_TARGET_SLOT) ? FULL_WEIGHT : '0;
            fade_rate_q[slot] <= '0;
            numerator_q[slot] <= HALF_LEN;
          end
          target_q <= RESET_TARGET_SLOT;
          step_q   <= LAST_STEP;
        end else if (ramp_start) begin
          for (int unsigned slot = 0; slot < N_SLOTS; slot++) begin
            if (start_is_target[slot]) begin
              code_q[slot] <= new_code;
            end
          end
          weight_q <= start_weight;
          fade_rate_q <= start_rate;
          numerator_q <= start_numerator;
          target_q <= start_target;
          step_q <= FIRST_STEP;
        end else if (ramp_advance) begin
          weight_q <= advance_weight;
          numerator_q <= advance_numerator;
          step_q <= step_q + RAMP_STEP_W'(1);
        end
      end

      assign slot_code[output_idx]   = code_q;
      assign slot_weight[output_idx] = weight_q;
      assign target_slot[output_idx] = target_q;
      assign ramp_step[output_idx]   = step_q;
    end

    // A new ramp always begins short of its last step (L > 1); otherwise the
    // output stays mid-ramp only if its advance does not reach step L.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        xfade_active_q <= 1'b0;
      end else if (sample_tick) begin
        xfade_active_q <= (source_changed != '0) || (ramp_continues != '0);
      end
    end

    assign xfade_active = xfade_active_q;
  end else begin : gen_hard_cut
    // L = 1: the target is heard alone from the sample after the take, so one
    // slot per output holds it and the other two stay silent with weight 0.
    entry_t [N_OUTPUTS-1:0] code_q;
    entry_t [N_OUTPUTS-1:0] in_force_entry;

    assign in_force_entry = commit_bus.pending ? commit_bus.shadow_entry : commit_bus.active_entry;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        code_q <= {N_OUTPUTS{CODE_SILENCE}};
      end else if (sample_tick) begin
        // The entry in force after this tick: the shadow's when it commits a
        // pending take, else the active table's.
        for (int unsigned output_idx = 0; output_idx < N_OUTPUTS; output_idx++) begin
          code_q[output_idx] <= entry_to_code(in_force_entry[output_idx]);
        end
      end
    end

    for (genvar output_idx = 0; output_idx < N_OUTPUTS; output_idx++) begin : gen_output
      for (genvar slot = 0; slot < N_SLOTS; slot++) begin : gen_slot
        if (slot == RESET_TARGET_SLOT) begin : gen_target
          assign slot_code[output_idx][slot]   = code_q[output_idx];
          assign slot_weight[output_idx][slot] = FULL_WEIGHT;
        end else begin : gen_silent
          assign slot_code[output_idx][slot]   = CODE_SILENCE;
          assign slot_weight[output_idx][slot] = '0;
        end
      end
      assign target_slot[output_idx] = RESET_TARGET_SLOT;
      // A cut completes within one sample: every sample is at the last step.
      assign ramp_step[output_idx]   = LAST_STEP;
    end

    assign xfade_active = 1'b0;
  end

  // The mix bus: the target's code, then the two other slots in increasing
  // slot number with their weights, which stay below L and fit WEIGHT_W bits.
  always_comb begin
    for (int unsigned output_idx = 0; output_idx < N_OUTPUTS; output_idx++) begin
      mix_code_target[output_idx] = slot_code[output_idx][target_slot[output_idx]];
      for (int unsigned rank = 0; rank < N_OTHER_SLOTS; rank++) begin
        mix_code_other[output_idx][rank] =
            slot_code[output_idx][other_slot(target_slot[output_idx], SLOT_IDX_W'(rank))];
        mix_weight_other[output_idx][rank] = slot_weight[output_idx][
            other_slot(target_slot[output_idx], SLOT_IDX_W'(rank))][WEIGHT_W-1:0];
      end
    end
  end

  assign mix_bus.code_target  = mix_code_target;
  assign mix_bus.code_other   = mix_code_other;
  assign mix_bus.weight_other = mix_weight_other;

endmodule
