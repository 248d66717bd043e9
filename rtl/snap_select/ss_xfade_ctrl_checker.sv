// Assertions on ss_xfade_ctrl: weights that sum to L, the ramp position, codes
// and weights that move only at tick edges, the target against the active
// table, the target choice and eviction on a commit, the ramp weights, and
// xfade_active. Bound to ss_xfade_ctrl.
module ss_xfade_ctrl_checker
  import snap_select_pkg::*;
#(
    parameter  int unsigned N_OUTPUTS     = 16,
    parameter  int unsigned XFADE_LEN     = 64,
    localparam int unsigned RAMP_SHIFT    = $clog2(XFADE_LEN),
    localparam int unsigned WEIGHT_W      = clog2_min1(XFADE_LEN),
    localparam int unsigned SLOT_WEIGHT_W = RAMP_SHIFT + 1,
    localparam int unsigned RAMP_STEP_W   = RAMP_SHIFT + 1
) (
    input logic                                                         clk,
    input logic                                                         rst_n,
    input logic                                                         sample_tick,
    input logic                                                         commit,
    input entry_t [N_OUTPUTS-1:0]                                       shadow_entry,
    input entry_t [N_OUTPUTS-1:0]                                       active_entry,
    input entry_t [N_OUTPUTS-1:0]                                       code_target,
    input entry_t [N_OUTPUTS-1:0][N_OTHER_SLOTS-1:0]                    code_other,
    input logic   [N_OUTPUTS-1:0][N_OTHER_SLOTS-1:0][     WEIGHT_W-1:0] weight_other,
    input logic                                                         xfade_active,
    input entry_t [N_OUTPUTS-1:0][      N_SLOTS-1:0]                    slot_code,
    input logic   [N_OUTPUTS-1:0][      N_SLOTS-1:0][SLOT_WEIGHT_W-1:0] slot_weight,
    input logic   [N_OUTPUTS-1:0][   SLOT_IDX_W-1:0]                    target_slot,
    input logic   [N_OUTPUTS-1:0][  RAMP_STEP_W-1:0]                    ramp_step
);

  localparam int unsigned WEIGHT_TOTAL_W = SLOT_WEIGHT_W + 2;
  localparam logic [SLOT_WEIGHT_W-1:0] FULL_WEIGHT = SLOT_WEIGHT_W'(XFADE_LEN);
  localparam logic [RAMP_STEP_W-1:0] FIRST_STEP = RAMP_STEP_W'(1);
  localparam logic [RAMP_STEP_W-1:0] LAST_STEP = RAMP_STEP_W'(XFADE_LEN);
  localparam logic [SLOT_IDX_W-1:0] LAST_SLOT = SLOT_IDX_W'(N_SLOTS - 1);

  // What each clock edge brought, kept in registers so that the assertions
  // compare against the values at that edge rather than a $past of logic
  // computed here.
  logic                   reset_seen_q;
  logic                   tick_q;
  logic                   commit_q;
  entry_t [N_OUTPUTS-1:0] committed_code_q;
  logic   [N_OUTPUTS-1:0] code_change_q;

  entry_t [N_OUTPUTS-1:0] new_code;
  // This tick edge brings output o a code other than its target's: a ramp starts.
  logic   [N_OUTPUTS-1:0] code_change;
  logic   [N_OUTPUTS-1:0] mid_ramp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen_q     <= 1'b1;
      tick_q           <= 1'b0;
      commit_q         <= 1'b0;
      committed_code_q <= {N_OUTPUTS{CODE_SILENCE}};
      code_change_q    <= '0;
    end else begin
      reset_seen_q     <= 1'b0;
      tick_q           <= sample_tick;
      commit_q         <= sample_tick && commit;
      committed_code_q <= new_code;
      code_change_q    <= code_change;
    end
  end

  for (genvar output_idx = 0; output_idx < N_OUTPUTS; output_idx++) begin : gen_output
    logic   [WEIGHT_TOTAL_W-1:0]                    weight_total;
    // Slot state one clock back, to compare each edge's change with its cause.
    entry_t [       N_SLOTS-1:0]                    slot_code_q;
    logic   [       N_SLOTS-1:0][SLOT_WEIGHT_W-1:0] slot_weight_q;
    logic   [   RAMP_STEP_W-1:0]                    ramp_step_q;
    logic   [    SLOT_IDX_W-1:0]                    target_slot_q;
    logic                                           mid_ramp_q;

    assign new_code[output_idx] = entry_to_code(shadow_entry[output_idx]);
    assign code_change[output_idx] = sample_tick && commit
        && (new_code[output_idx] != code_target[output_idx]);
    assign mid_ramp[output_idx] = (ramp_step[output_idx] != LAST_STEP);

    always_comb begin
      weight_total = '0;
      for (int unsigned slot = 0; slot < N_SLOTS; slot++) begin
        weight_total = weight_total + WEIGHT_TOTAL_W'(slot_weight[output_idx][slot]);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        slot_code_q   <= '0;
        slot_weight_q <= '0;
        ramp_step_q   <= '0;
        target_slot_q <= '0;
        mid_ramp_q    <= 1'b0;
      end else begin
        slot_code_q   <= slot_code[output_idx];
        slot_weight_q <= slot_weight[output_idx];
        ramp_step_q   <= ramp_step[output_idx];
        target_slot_q <= target_slot[output_idx];
        mid_ramp_q    <= mid_ramp[output_idx];
      end
    end

    // verilog_format: off
    a_weights_sum_to_len: assert property (@(posedge clk) disable iff (!rst_n)
        weight_total == WEIGHT_TOTAL_W'(XFADE_LEN))
      else $error("output %0d: slot weights sum to %0d, not %0d", output_idx, weight_total,
                  XFADE_LEN);

    a_target_slot_legal: assert property (@(posedge clk) disable iff (!rst_n)
        target_slot[output_idx] <= LAST_SLOT)
      else $error("output %0d: target slot %0d does not exist", output_idx,
                  target_slot[output_idx]);

    a_ramp_step_range: assert property (@(posedge clk) disable iff (!rst_n)
        32'(ramp_step[output_idx]) inside {[1 : XFADE_LEN]})
      else $error("output %0d: ramp position %0d outside 1 .. %0d", output_idx,
                  ramp_step[output_idx], XFADE_LEN);

    // At the last step the target is heard alone.
    a_rest_target_alone: assert property (@(posedge clk) disable iff (!rst_n)
        !mid_ramp[output_idx] |->
            slot_weight[output_idx][target_slot[output_idx]] == FULL_WEIGHT)
      else $error("output %0d: at rest but the target does not carry the full weight",
                  output_idx);

    a_target_code_presented: assert property (@(posedge clk) disable iff (!rst_n)
        code_target[output_idx] == slot_code[output_idx][target_slot[output_idx]])
      else $error("output %0d: code_target is not the target slot's code", output_idx);

    a_target_is_active_entry: assert property (@(posedge clk) disable iff (!rst_n)
        code_target[output_idx] == entry_to_code(active_entry[output_idx]))
      else $error("output %0d: target code %0h is not the active entry's code %0h", output_idx,
                  code_target[output_idx], entry_to_code(active_entry[output_idx]));

    a_commit_loads_code: assert property (@(posedge clk) disable iff (!rst_n)
        commit_q |-> code_target[output_idx] == committed_code_q[output_idx])
      else $error("output %0d: the target after a commit does not hold the new code",
                  output_idx);

    a_same_code_keeps_target: assert property (@(posedge clk) disable iff (!rst_n)
        !reset_seen_q && !code_change_q[output_idx] |->
            target_slot[output_idx] == target_slot_q && slot_code[output_idx] == slot_code_q)
      else $error("output %0d: target or slot codes moved without a new code", output_idx);

    a_new_code_starts_ramp: assert property (@(posedge clk) disable iff (!rst_n)
        code_change_q[output_idx] |-> ramp_step[output_idx] == FIRST_STEP)
      else $error("output %0d: a new code did not start a ramp at step 1", output_idx);

    a_ramp_advances: assert property (@(posedge clk) disable iff (!rst_n)
        tick_q && !code_change_q[output_idx] && mid_ramp_q |->
            ramp_step[output_idx] == ramp_step_q + FIRST_STEP)
      else $error("output %0d: a running ramp did not advance by one step", output_idx);

    a_rest_holds: assert property (@(posedge clk) disable iff (!rst_n)
        !reset_seen_q && !code_change_q[output_idx] && !mid_ramp_q |->
            slot_weight[output_idx] == slot_weight_q && !mid_ramp[output_idx])
      else $error("output %0d: weights moved at rest without a new code", output_idx);

    a_state_moves_on_ticks: assert property (@(posedge clk) disable iff (!rst_n)
        !reset_seen_q && !tick_q |->
            slot_code[output_idx] == slot_code_q && slot_weight[output_idx] == slot_weight_q
            && target_slot[output_idx] == target_slot_q && ramp_step[output_idx] == ramp_step_q)
      else $error("output %0d: crossfade state changed without a tick edge", output_idx);

    a_mix_moves_on_ticks: assert property (@(posedge clk) disable iff (!rst_n)
        !reset_seen_q && $changed({code_target[output_idx], code_other[output_idx],
                                   weight_other[output_idx]}) |-> tick_q)
      else $error("output %0d: mix bus codes or weights changed without a tick edge",
                  output_idx);

    for (genvar slot = 0; slot < N_SLOTS; slot++) begin : gen_slot
      a_fading_below_full: assert property (@(posedge clk) disable iff (!rst_n)
          target_slot[output_idx] != SLOT_IDX_W'(slot) |->
              slot_weight[output_idx][slot] < FULL_WEIGHT)
        else $error("output %0d: non-target slot %0d carries the full weight", output_idx, slot);

      // A ramp only takes weight away from the slots that are not its target.
      a_fading_non_increasing: assert property (@(posedge clk) disable iff (!rst_n)
          !reset_seen_q && !code_change_q[output_idx] && target_slot_q != SLOT_IDX_W'(slot) |->
              slot_weight[output_idx][slot] <= slot_weight_q[slot])
        else $error("output %0d: fading slot %0d gained weight", output_idx, slot);

      a_code_changes_as_target: assert property (@(posedge clk) disable iff (!rst_n)
          !reset_seen_q && slot_code[output_idx][slot] != slot_code_q[slot] |->
              code_change_q[output_idx] && target_slot[output_idx] == SLOT_IDX_W'(slot))
        else $error("output %0d: slot %0d changed code without becoming the target",
                    output_idx, slot);
    end
    // verilog_format: on

    // The target choice needs three slots; with L = 1 slot 0 is always the
    // target and the two others stay silent.
    if (XFADE_LEN > 1) begin : gen_target_choice
      // The slot state at each tick edge, kept for the clock after it, where
      // the target chosen and the step-1 weights are checked against it. In
      // order: the lowest slot already holding the new code (which keeps a
      // reversal exact), else the lowest slot of weight 0, else eviction: the
      // lightest slot (lowest number on a tie) gives its weight to the
      // heaviest of the other two (lowest number on a tie) and becomes the
      // target.
      logic        [N_SLOTS-1:0][SLOT_WEIGHT_W-1:0] start_weight_q;
      logic        [N_SLOTS-1:0]                    held_new_code_q;
      // Start weights of the ramp in progress, after any eviction.
      logic        [N_SLOTS-1:0][SLOT_WEIGHT_W-1:0] ramp_weight_q;

      logic                                         any_holds;
      logic                                         any_zero;
      logic                                         evicting;
      int unsigned                                  holding_slot;
      int unsigned                                  zero_slot;
      int unsigned                                  lightest_slot;
      int unsigned                                  heaviest_other_slot;
      int unsigned                                  third_slot;
      int unsigned                                  expected_target;
      int unsigned                                  adjusted_weight     [N_SLOTS];
      int unsigned                                  first_step_weight   [N_SLOTS];
      int unsigned                                  ramp_weight_expected[N_SLOTS];

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          start_weight_q  <= '0;
          held_new_code_q <= '0;
          ramp_weight_q   <= '0;
        end else begin
          if (sample_tick) begin
            start_weight_q <= slot_weight[output_idx];
            for (int unsigned slot = 0; slot < N_SLOTS; slot++) begin
              held_new_code_q[slot] <= (slot_code[output_idx][slot] == new_code[output_idx]);
            end
          end
          if (code_change_q[output_idx]) begin
            for (int unsigned slot = 0; slot < N_SLOTS; slot++) begin
              ramp_weight_q[slot] <= SLOT_WEIGHT_W'(adjusted_weight[slot]);
            end
          end
        end
      end

      always_comb begin
        any_holds = 1'b0;
        any_zero = 1'b0;
        holding_slot = 0;
        zero_slot = 0;
        lightest_slot = 0;
        for (int unsigned slot = 0; slot < N_SLOTS; slot++) begin
          if (held_new_code_q[slot] && !any_holds) begin
            any_holds = 1'b1;
            holding_slot = slot;
          end
          if (start_weight_q[slot] == '0 && !any_zero) begin
            any_zero  = 1'b1;
            zero_slot = slot;
          end
          if (start_weight_q[slot] < start_weight_q[lightest_slot]) begin
            lightest_slot = slot;
          end
        end
        heaviest_other_slot = (lightest_slot == 0) ? 1 : 0;
        for (int unsigned slot = 0; slot < N_SLOTS; slot++) begin
          if (slot != lightest_slot
              && start_weight_q[slot] > start_weight_q[heaviest_other_slot]) begin
            heaviest_other_slot = slot;
          end
        end
        third_slot = N_SLOTS * (N_SLOTS - 1) / 2 - lightest_slot - heaviest_other_slot;
        evicting = !any_holds && !any_zero;
        expected_target = any_holds ? holding_slot : (any_zero ? zero_slot : lightest_slot);

        for (int unsigned slot = 0; slot < N_SLOTS; slot++) begin
          adjusted_weight[slot] = 32'(start_weight_q[slot]);
        end
        if (evicting) begin
          adjusted_weight[heaviest_other_slot] = 32'(start_weight_q[heaviest_other_slot])
              + 32'(start_weight_q[lightest_slot]);
          adjusted_weight[lightest_slot] = 0;
        end

        // A slot that is not the target has (a_k * (L - j) + L/2) >> S at
        // step j, a_k its start weight.
        for (int unsigned slot = 0; slot < N_SLOTS; slot++) begin
          first_step_weight[slot] =
              (adjusted_weight[slot] * (XFADE_LEN - 1) + XFADE_LEN / 2) >> RAMP_SHIFT;
          ramp_weight_expected[slot] = (32'(ramp_weight_q[slot])
              * (XFADE_LEN - 32'(ramp_step[output_idx])) + XFADE_LEN / 2) >> RAMP_SHIFT;
        end
      end

      // verilog_format: off
      a_target_choice: assert property (@(posedge clk) disable iff (!rst_n)
          code_change_q[output_idx] && !evicting |->
              32'(target_slot[output_idx]) == expected_target)
        else $error("output %0d: target slot %0d chosen, expected slot %0d, the lowest %s",
                    output_idx, target_slot[output_idx], expected_target,
                    any_holds ? "holding the new code" : "of weight 0");

      a_evict_target: assert property (@(posedge clk) disable iff (!rst_n)
          code_change_q[output_idx] && evicting |->
              32'(target_slot[output_idx]) == lightest_slot)
        else $error("output %0d: eviction from weights %0d, %0d, %0d chose slot %0d,",
                    output_idx, start_weight_q[0], start_weight_q[1], start_weight_q[2],
                    target_slot[output_idx], " expected the lightest slot %0d", lightest_slot);

      a_evict_weights: assert property (@(posedge clk) disable iff (!rst_n)
          code_change_q[output_idx] && evicting |->
              32'(slot_weight[output_idx][heaviest_other_slot])
                  == first_step_weight[heaviest_other_slot]
              && 32'(slot_weight[output_idx][third_slot]) == first_step_weight[third_slot])
        else $error("output %0d: eviction of slot %0d into slot %0d from weights %0d, %0d, %0d:",
                    output_idx, lightest_slot, heaviest_other_slot, start_weight_q[0],
                    start_weight_q[1], start_weight_q[2], " step 1 gives slot %0d weight %0d",
                    heaviest_other_slot, slot_weight[output_idx][heaviest_other_slot],
                    " (expected %0d) and slot %0d weight %0d (expected %0d)",
                    first_step_weight[heaviest_other_slot], third_slot,
                    slot_weight[output_idx][third_slot], first_step_weight[third_slot]);
      // verilog_format: on

      for (genvar slot = 0; slot < N_SLOTS; slot++) begin : gen_ramp_slot
        // verilog_format: off
        a_ramp_start_weight: assert property (@(posedge clk) disable iff (!rst_n)
            code_change_q[output_idx] && !evicting && expected_target != slot |->
                32'(slot_weight[output_idx][slot]) == first_step_weight[slot])
          else $error("output %0d: slot %0d has weight %0d at step 1 of a ramp from %0d,",
                      output_idx, slot, slot_weight[output_idx][slot], start_weight_q[slot],
                      " expected %0d", first_step_weight[slot]);

        // Later steps and the rest state follow the same formula from the
        // start weights kept at the ramp's first step.
        a_ramp_weight: assert property (@(posedge clk) disable iff (!rst_n)
            !reset_seen_q && !code_change_q[output_idx]
                && 32'(target_slot[output_idx]) != slot |->
                32'(slot_weight[output_idx][slot]) == ramp_weight_expected[slot])
          else $error("output %0d: slot %0d has weight %0d at ramp step %0d from %0d,",
                      output_idx, slot, slot_weight[output_idx][slot], ramp_step[output_idx],
                      ramp_weight_q[slot], " expected %0d", ramp_weight_expected[slot]);
        // verilog_format: on
      end
    end else begin : gen_hard_cut
      // verilog_format: off
      a_cut_others_silent: assert property (@(posedge clk) disable iff (!rst_n)
          weight_other[output_idx] == '0
              && code_other[output_idx] == {N_OTHER_SLOTS{CODE_SILENCE}})
        else $error("output %0d: hard cut presents another slot", output_idx);
      // verilog_format: on
    end
  end

  // verilog_format: off
  a_xfade_active_mid_ramp: assert property (@(posedge clk) disable iff (!rst_n)
      xfade_active == (mid_ramp != '0))
    else $error("xfade_active %0b while outputs mid-ramp are %0h", xfade_active, mid_ramp);

  a_outputs_known: assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({code_target, code_other, weight_other, xfade_active}))
    else $error("crossfade control output unknown out of reset");
  // verilog_format: on

endmodule

bind ss_xfade_ctrl ss_xfade_ctrl_checker #(
    .N_OUTPUTS(N_OUTPUTS),
    .XFADE_LEN(XFADE_LEN)
) u_ss_xfade_ctrl_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .sample_tick (sample_tick),
    .commit      (commit_bus.commit),
    .shadow_entry(commit_bus.shadow_entry),
    .active_entry(commit_bus.active_entry),
    .code_target (mix_bus.code_target),
    .code_other  (mix_bus.code_other),
    .weight_other(mix_bus.weight_other),
    .xfade_active(xfade_active),
    .slot_code   (slot_code),
    .slot_weight (slot_weight),
    .target_slot (target_slot),
    .ramp_step   (ramp_step)
);
