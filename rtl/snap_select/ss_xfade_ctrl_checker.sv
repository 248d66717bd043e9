// Assertions on ss_xfade_ctrl: weights that sum to L, the ramp position, codes
// and weights that move only at tick edges, the target against the active
// table, the target choice on a commit, and xfade_active. Bound to ss_xfade_ctrl.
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
      // Rules 1 and 2, captured at the tick edge and checked on the next clock:
      // the lowest slot already holding the new code (which keeps a reversal
      // exact), else the lowest slot of weight 0.
      logic [   N_SLOTS-1:0] holds_new_code;
      logic [   N_SLOTS-1:0] weight_is_zero;
      logic [SLOT_IDX_W-1:0] lowest_holding_slot;
      logic [SLOT_IDX_W-1:0] lowest_zero_slot;
      logic                  choice_due;
      logic [SLOT_IDX_W-1:0] expected_target;

      always_comb begin
        for (int unsigned slot = 0; slot < N_SLOTS; slot++) begin
          holds_new_code[slot] = (slot_code[output_idx][slot] == new_code[output_idx]);
          weight_is_zero[slot] = (slot_weight[output_idx][slot] == '0);
        end
        lowest_holding_slot = '0;
        lowest_zero_slot = '0;
        for (int slot = N_SLOTS - 1; slot >= 0; slot--) begin
          if (holds_new_code[slot]) begin
            lowest_holding_slot = SLOT_IDX_W'(slot);
          end
          if (weight_is_zero[slot]) begin
            lowest_zero_slot = SLOT_IDX_W'(slot);
          end
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          choice_due      <= 1'b0;
          expected_target <= '0;
        end else begin
          choice_due <= code_change[output_idx] && (holds_new_code != '0 || weight_is_zero != '0);
          expected_target <= (holds_new_code != '0) ? lowest_holding_slot : lowest_zero_slot;
        end
      end

      // verilog_format: off
      a_target_choice: assert property (@(posedge clk) disable iff (!rst_n)
          choice_due |-> target_slot[output_idx] == expected_target)
        else $error("output %0d: target slot %0d chosen, the rules give %0d", output_idx,
                    target_slot[output_idx], expected_target);
      // verilog_format: on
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
  a_mix_moves_on_ticks: assert property (@(posedge clk) disable iff (!rst_n)
      !reset_seen_q && $changed({code_target, code_other, weight_other}) |-> tick_q)
    else $error("mix bus codes or weights changed without a tick edge");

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
