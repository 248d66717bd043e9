// Assertions on ss_xfade_ctrl: weights that sum to L and the ramp position on
// every clock; the engine's writes, one output per clock after each tick edge;
// a settled mix bus that repeats the active table; a reference of every
// output's next state (target choice, eviction, cut, ramp weights) and of the
// slot roles of each change at its write; xfade_active. Bound to ss_xfade_ctrl.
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
    input logic   [N_OUTPUTS-1:0]                                       xfade_bypass,
    input logic                                                         commit,
    input logic                                                         pending,
    input entry_t [N_OUTPUTS-1:0]                                       shadow_entry,
    input entry_t [N_OUTPUTS-1:0]                                       active_entry,
    input entry_t [N_OUTPUTS-1:0]                                       code_target,
    input entry_t [N_OUTPUTS-1:0][N_OTHER_SLOTS-1:0]                    code_other,
    input logic   [N_OUTPUTS-1:0][N_OTHER_SLOTS-1:0][     WEIGHT_W-1:0] weight_other,
    input logic                                                         xfade_active,
    input entry_t [N_OUTPUTS-1:0][      N_SLOTS-1:0]                    slot_code,
    input logic   [N_OUTPUTS-1:0][      N_SLOTS-1:0][SLOT_WEIGHT_W-1:0] slot_weight,
    input logic   [N_OUTPUTS-1:0][   SLOT_IDX_W-1:0]                    target_slot,
    input logic   [N_OUTPUTS-1:0][  RAMP_STEP_W-1:0]                    ramp_step,
    input logic   [N_OUTPUTS-1:0][      N_SLOTS-1:0][SLOT_WEIGHT_W-1:0] start_weight,
    input logic   [N_OUTPUTS-1:0]                                       bypass_q
);

  localparam int unsigned WEIGHT_TOTAL_W = SLOT_WEIGHT_W + 2;
  localparam logic [SLOT_WEIGHT_W-1:0] FULL_WEIGHT = SLOT_WEIGHT_W'(XFADE_LEN);
  localparam logic [RAMP_STEP_W-1:0] LAST_STEP = RAMP_STEP_W'(XFADE_LEN);
  localparam logic [SLOT_IDX_W-1:0] LAST_SLOT = SLOT_IDX_W'(N_SLOTS - 1);
  localparam logic [SLOT_IDX_W-1:0] RESET_TARGET_SLOT = SLOT_IDX_W'(0);
  // The engine writes output o at edge T+3+o, so the last output is written at
  // edge T+N_OUTPUTS+2 and the state is settled after it. With L = 1 there is
  // no engine: the codes are loaded at the tick edge itself.
  localparam int unsigned FIRST_WRITE_DELAY = 3;
  localparam int unsigned SETTLE_CLOCKS = (XFADE_LEN > 1) ? N_OUTPUTS + FIRST_WRITE_DELAY - 1 : 0;
  // Clock edges since the last tick edge, saturating one past the settle point.
  localparam int unsigned SINCE_TICK_MAX = N_OUTPUTS + FIRST_WRITE_DELAY;
  localparam int unsigned SINCE_TICK_W = $clog2(SINCE_TICK_MAX + 1);
  localparam logic [SINCE_TICK_W-1:0] SINCE_TICK_LAST = SINCE_TICK_W'(SINCE_TICK_MAX);
  localparam logic [SINCE_TICK_W-1:0] SETTLE_POINT = SINCE_TICK_W'(SETTLE_CLOCKS);

  // Slot number of the rank-th non-target slot, counting in increasing slot number.
  function automatic logic [SLOT_IDX_W-1:0] other_slot(logic [SLOT_IDX_W-1:0] target,
                                                       logic [SLOT_IDX_W-1:0] rank);
    return (rank >= target) ? rank + SLOT_IDX_W'(1) : rank;
  endfunction

  // A non-target slot's weight at ramp step j from its start weight a_k:
  // (a_k * (L - j) + L/2) >> S.
  function automatic int unsigned ramp_weight(int unsigned start, int unsigned step);
    return (start * (XFADE_LEN - step) + XFADE_LEN / 2) >> RAMP_SHIFT;
  endfunction

  // since_tick_q after edge T+k holds k (saturating); after reset it reads as
  // settled. reset_seen_q and tick_q say what the last edge was, so that a
  // comparison with the value one clock back can tell the edges that may
  // change things.
  logic [SINCE_TICK_W-1:0] since_tick_q;
  logic                    reset_seen_q;
  logic                    tick_q;
  logic                    tick_seen_q;
  logic                    xfade_active_q;
  logic                    settled;
  logic [   N_OUTPUTS-1:0] mid_ramp;
  // Per output, from the state at a tick edge: mid-ramp after the pass it starts.
  logic [   N_OUTPUTS-1:0] ramps_after_tick;
  logic                    xfade_active_expected_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_tick_q            <= SINCE_TICK_LAST;
      reset_seen_q            <= 1'b1;
      tick_q                  <= 1'b0;
      tick_seen_q             <= 1'b0;
      xfade_active_q          <= 1'b0;
      xfade_active_expected_q <= 1'b0;
    end else begin
      reset_seen_q   <= 1'b0;
      tick_q         <= sample_tick;
      xfade_active_q <= xfade_active;
      if (sample_tick) begin
        since_tick_q <= '0;
        tick_seen_q <= 1'b1;
        xfade_active_expected_q <= (ramps_after_tick != '0);
      end else if (since_tick_q != SINCE_TICK_LAST) begin
        since_tick_q <= since_tick_q + SINCE_TICK_W'(1);
      end
    end
  end

  // The sampled state belongs to a completed pass: edge T+N_OUTPUTS+2 or later
  // (always with L = 1), or reset with no tick since.
  assign settled = (SETTLE_CLOCKS == 0) || (since_tick_q >= SETTLE_POINT);

  for (genvar output_idx = 0; output_idx < N_OUTPUTS; output_idx++) begin : gen_output
    logic   [WEIGHT_TOTAL_W-1:0]                    weight_total;
    // State and mix bus one clock back.
    entry_t [       N_SLOTS-1:0]                    slot_code_q;
    logic   [       N_SLOTS-1:0][SLOT_WEIGHT_W-1:0] slot_weight_q;
    logic   [   RAMP_STEP_W-1:0]                    ramp_step_q;
    logic   [    SLOT_IDX_W-1:0]                    target_slot_q;
    entry_t                                         code_target_q;
    entry_t [ N_OTHER_SLOTS-1:0]                    code_other_q;
    logic   [ N_OTHER_SLOTS-1:0][     WEIGHT_W-1:0] weight_other_q;
    // The mix bus as the slot state defines it.
    entry_t [ N_OTHER_SLOTS-1:0]                    state_code_other;
    logic   [ N_OTHER_SLOTS-1:0][     WEIGHT_W-1:0] state_weight_other;
    entry_t                                         active_code;
    // The code of the entry in force after a tick edge, from registers: the
    // shadow's while a take is pending, else the active table's.
    entry_t                                         in_force_code;
    logic                                           mix_moved;

    assign mid_ramp[output_idx] = (ramp_step[output_idx] != LAST_STEP);
    assign active_code = entry_to_code(active_entry[output_idx]);
    assign in_force_code = entry_to_code(
        pending ? shadow_entry[output_idx] : active_entry[output_idx]
    );

    always_comb begin
      weight_total = '0;
      for (int unsigned slot = 0; slot < N_SLOTS; slot++) begin
        weight_total = weight_total + WEIGHT_TOTAL_W'(slot_weight[output_idx][slot]);
      end
      for (int unsigned rank = 0; rank < N_OTHER_SLOTS; rank++) begin
        state_code_other[rank] =
            slot_code[output_idx][other_slot(target_slot[output_idx], SLOT_IDX_W'(rank))];
        state_weight_other[rank] = slot_weight[output_idx][
            other_slot(target_slot[output_idx], SLOT_IDX_W'(rank))][WEIGHT_W-1:0];
      end
    end

    always_ff @(posedge clk) begin
      slot_code_q    <= slot_code[output_idx];
      slot_weight_q  <= slot_weight[output_idx];
      ramp_step_q    <= ramp_step[output_idx];
      target_slot_q  <= target_slot[output_idx];
      code_target_q  <= code_target[output_idx];
      code_other_q   <= code_other[output_idx];
      weight_other_q <= weight_other[output_idx];
    end

    assign mix_moved = (code_target[output_idx] != code_target_q)
        || (code_other[output_idx] != code_other_q) || (weight_other[output_idx] != weight_other_q);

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

    a_reset_state: assert property (@(posedge clk) disable iff (!rst_n)
        reset_seen_q |->
            slot_code[output_idx] == {N_SLOTS{CODE_SILENCE}}
            && target_slot[output_idx] == RESET_TARGET_SLOT
            && slot_weight[output_idx][RESET_TARGET_SLOT] == FULL_WEIGHT
            && !mid_ramp[output_idx])
      else $error("output %0d: not in the reset state after reset", output_idx);

    // Once settled the mix bus presents the state: the target's code, then the
    // two other slots in increasing slot number with their weights.
    a_mix_presents_state: assert property (@(posedge clk) disable iff (!rst_n)
        settled |->
            code_target[output_idx] == slot_code[output_idx][target_slot[output_idx]]
            && code_other[output_idx] == state_code_other
            && weight_other[output_idx] == state_weight_other)
      else $error("output %0d: the settled mix bus does not present the slot state", output_idx);

    // The active table is what every output follows between takes.
    a_target_is_active_entry: assert property (@(posedge clk) disable iff (!rst_n)
        settled |-> code_target[output_idx] == active_code)
      else $error("output %0d: settled target code %0h is not the active entry's code %0h",
                  output_idx, code_target[output_idx], active_code);

    // From the settle point to the next tick edge nothing moves.
    a_mix_holds_when_settled: assert property (@(posedge clk) disable iff (!rst_n)
        !reset_seen_q && since_tick_q > SETTLE_POINT |-> !mix_moved)
      else $error("output %0d: mix bus moved after the settle point, %0d clocks after the tick",
                  output_idx, SETTLE_CLOCKS);

    a_state_holds_when_settled: assert property (@(posedge clk) disable iff (!rst_n)
        !reset_seen_q && since_tick_q > SETTLE_POINT |->
            slot_code[output_idx] == slot_code_q && slot_weight[output_idx] == slot_weight_q
            && target_slot[output_idx] == target_slot_q && ramp_step[output_idx] == ramp_step_q)
      else $error("output %0d: crossfade state moved after the settle point", output_idx);

    for (genvar slot = 0; slot < N_SLOTS; slot++) begin : gen_slot
      a_fading_below_full: assert property (@(posedge clk) disable iff (!rst_n)
          target_slot[output_idx] != SLOT_IDX_W'(slot) |->
              slot_weight[output_idx][slot] < FULL_WEIGHT)
        else $error("output %0d: non-target slot %0d carries the full weight", output_idx, slot);
    end

    // Start weights steer a running ramp; at rest they are not used.
    a_start_weights_known: assert property (@(posedge clk) disable iff (!rst_n)
        mid_ramp[output_idx] |-> !$isunknown(start_weight[output_idx]))
      else $error("output %0d: start weights unknown mid-ramp", output_idx);
    // verilog_format: on

    if (XFADE_LEN > 1) begin : gen_engine
      // This output's write slot: the edge T+3+o of the latest tick edge T, the
      // only edge at which its state may change (start weights count only while
      // they steer a ramp). A tick at that very edge cancels the write.
      localparam logic [SINCE_TICK_W-1:0] BEFORE_WRITE = SINCE_TICK_W'(output_idx
                                                                      + FIRST_WRITE_DELAY - 1);
      logic                                  write_slot_q;
      logic [N_SLOTS-1:0][SLOT_WEIGHT_W-1:0] start_weight_q;
      // The xfade_bypass pin at the last tick edge.
      logic                                  seen_bypass_q;

      // At a tick edge, from the output's state as it stands there (also after
      // a tick that came too early): a change ramps unless bypassed, else a
      // running ramp stays mid-ramp unless its next step is the last.
      assign ramps_after_tick[output_idx] =
          (in_force_code != slot_code[output_idx][target_slot[output_idx]])
          ? !xfade_bypass[output_idx]
          : (32'(ramp_step[output_idx]) + 1 < XFADE_LEN);

      // The state the engine reads (the state after the tick edge) and the
      // code of the active entry after that edge, taken on the clock after
      // each tick edge; the bypass bit is the pin at the tick edge.
      entry_t      [    N_SLOTS-1:0]                    seen_code_q;
      logic        [    N_SLOTS-1:0][SLOT_WEIGHT_W-1:0] seen_weight_q;
      logic        [ SLOT_IDX_W-1:0]                    seen_target_q;
      logic        [RAMP_STEP_W-1:0]                    seen_step_q;
      logic        [    N_SLOTS-1:0][SLOT_WEIGHT_W-1:0] seen_start_q;
      entry_t                                           seen_new_code_q;

      logic                                             check_pass;
      logic                                             changed;
      logic                                             cut;
      logic                                             any_holds;
      logic                                             any_zero;
      logic                                             evicting;
      int unsigned                                      holding_slot;
      int unsigned                                      zero_slot;
      int unsigned                                      lightest_slot;
      int unsigned                                      heaviest_other_slot;
      int unsigned                                      chosen_slot;
      int unsigned                                      adjusted_weight     [N_SLOTS];
      int unsigned                                      fade_total;
      // The state the pass must write.
      entry_t      [    N_SLOTS-1:0]                    expected_code;
      logic        [    N_SLOTS-1:0][SLOT_WEIGHT_W-1:0] expected_weight;
      logic        [ SLOT_IDX_W-1:0]                    expected_target;
      logic        [RAMP_STEP_W-1:0]                    expected_step;
      logic        [    N_SLOTS-1:0][SLOT_WEIGHT_W-1:0] expected_start;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          write_slot_q  <= 1'b0;
          seen_bypass_q <= 1'b0;
        end else begin
          write_slot_q <= (since_tick_q == BEFORE_WRITE) && !sample_tick;
          if (sample_tick) begin
            seen_bypass_q <= xfade_bypass[output_idx];
          end
        end
      end

      always_ff @(posedge clk) begin
        start_weight_q <= start_weight[output_idx];
        if (since_tick_q == '0) begin
          seen_code_q     <= slot_code[output_idx];
          seen_weight_q   <= slot_weight[output_idx];
          seen_target_q   <= target_slot[output_idx];
          seen_step_q     <= ramp_step[output_idx];
          seen_start_q    <= start_weight[output_idx];
          seen_new_code_q <= active_code;
        end
      end

      // The reference is compared once per pass, with the state after the
      // pass's last write.
      assign check_pass = (since_tick_q == SETTLE_POINT);

      // Target choice, in order: the lowest slot already holding the new code
      // (which keeps a reversal exact), else the lowest slot of weight 0, else
      // eviction: the lightest slot (lowest number on a tie) gives its weight to
      // the heaviest of the other two (lowest number on a tie) and becomes the
      // target.
      always_comb begin
        changed = (seen_new_code_q != seen_code_q[seen_target_q]);
        cut = changed && seen_bypass_q;
        any_holds = 1'b0;
        any_zero = 1'b0;
        holding_slot = 0;
        zero_slot = 0;
        lightest_slot = 0;
        for (int unsigned slot = 0; slot < N_SLOTS; slot++) begin
          if (seen_code_q[slot] == seen_new_code_q && !any_holds) begin
            any_holds = 1'b1;
            holding_slot = slot;
          end
          if (seen_weight_q[slot] == '0 && !any_zero) begin
            any_zero  = 1'b1;
            zero_slot = slot;
          end
          if (seen_weight_q[slot] < seen_weight_q[lightest_slot]) begin
            lightest_slot = slot;
          end
        end
        heaviest_other_slot = (lightest_slot == 0) ? 1 : 0;
        for (int unsigned slot = 0; slot < N_SLOTS; slot++) begin
          if (slot != lightest_slot
              && seen_weight_q[slot] > seen_weight_q[heaviest_other_slot]) begin
            heaviest_other_slot = slot;
          end
        end
        evicting = !any_holds && !any_zero;
        chosen_slot = any_holds ? holding_slot : (any_zero ? zero_slot : lightest_slot);
        for (int unsigned slot = 0; slot < N_SLOTS; slot++) begin
          adjusted_weight[slot] = 32'(seen_weight_q[slot]);
        end
        if (evicting) begin
          adjusted_weight[heaviest_other_slot] = 32'(seen_weight_q[heaviest_other_slot])
              + 32'(seen_weight_q[lightest_slot]);
          adjusted_weight[lightest_slot] = 0;
        end

        expected_code   = seen_code_q;
        expected_weight = seen_weight_q;
        expected_target = seen_target_q;
        expected_step   = seen_step_q;
        expected_start  = seen_start_q;
        fade_total      = 0;
        if (changed) begin
          // A cut or a ramp start: the chosen slot takes the new code and
          // becomes the target. Both record the start weights of sample n,
          // eviction applied (0 for the target), so that the ramp formula at
          // step L of a cut also gives every non-target weight 0.
          expected_code[chosen_slot] = seen_new_code_q;
          expected_target = SLOT_IDX_W'(chosen_slot);
          for (int unsigned slot = 0; slot < N_SLOTS; slot++) begin
            expected_start[slot] = (slot == chosen_slot) ? '0 : SLOT_WEIGHT_W'(adjusted_weight[slot]);
          end
          if (cut) begin
            // The target alone at weight L, the ramp at its last step.
            expected_step = LAST_STEP;
            for (int unsigned slot = 0; slot < N_SLOTS; slot++) begin
              expected_weight[slot] = (slot == chosen_slot) ? FULL_WEIGHT : '0;
            end
          end else begin
            // Step 1 from the start weights of sample n, after any eviction.
            expected_step = RAMP_STEP_W'(1);
            for (int unsigned slot = 0; slot < N_SLOTS; slot++) begin
              if (slot != chosen_slot) begin
                expected_weight[slot] = SLOT_WEIGHT_W'(ramp_weight(adjusted_weight[slot], 1));
                fade_total            = fade_total + ramp_weight(adjusted_weight[slot], 1);
              end
            end
            expected_weight[chosen_slot] = SLOT_WEIGHT_W'(XFADE_LEN - fade_total);
          end
        end else if (seen_step_q != LAST_STEP) begin
          // The next step of the running ramp from its start weights.
          expected_step = seen_step_q + RAMP_STEP_W'(1);
          for (int unsigned slot = 0; slot < N_SLOTS; slot++) begin
            if (SLOT_IDX_W'(slot) != seen_target_q) begin
              expected_weight[slot] =
                  SLOT_WEIGHT_W'(ramp_weight(32'(seen_start_q[slot]), 32'(expected_step)));
              fade_total = fade_total + ramp_weight(32'(seen_start_q[slot]), 32'(expected_step));
            end
          end
          expected_weight[seen_target_q] = SLOT_WEIGHT_W'(XFADE_LEN - fade_total);
        end
      end

      // verilog_format: off
      a_written_in_own_slot: assert property (@(posedge clk) disable iff (!rst_n)
          !reset_seen_q && !write_slot_q |->
              slot_code[output_idx] == slot_code_q && slot_weight[output_idx] == slot_weight_q
              && target_slot[output_idx] == target_slot_q
              && ramp_step[output_idx] == ramp_step_q
              && (!mid_ramp[output_idx] || start_weight[output_idx] == start_weight_q))
        else $error("output %0d: state changed %0d clocks after the tick edge, not at its write",
                    output_idx, since_tick_q, " %0d clocks after it",
                    output_idx + FIRST_WRITE_DELAY);

      a_next_target: assert property (@(posedge clk) disable iff (!rst_n)
          check_pass |-> target_slot[output_idx] == expected_target)
        else $error("output %0d: target slot %0d after the pass, expected %0d (%s)", output_idx,
                    target_slot[output_idx], expected_target,
                    !changed ? "no change" : any_holds ? "the lowest slot holding the new code"
                        : any_zero ? "the lowest slot of weight 0" : "eviction of the lightest");

      a_next_codes: assert property (@(posedge clk) disable iff (!rst_n)
          check_pass |-> slot_code[output_idx] == expected_code)
        else $error("output %0d: slot codes %0h %0h %0h after the pass, expected %0h %0h %0h",
                    output_idx, slot_code[output_idx][0], slot_code[output_idx][1],
                    slot_code[output_idx][2], expected_code[0], expected_code[1],
                    expected_code[2]);

      a_next_step: assert property (@(posedge clk) disable iff (!rst_n)
          check_pass |-> ramp_step[output_idx] == expected_step)
        else $error("output %0d: ramp step %0d after the pass from step %0d, expected %0d (%s)",
                    output_idx, ramp_step[output_idx], seen_step_q, expected_step,
                    cut ? "a bypassed change cuts" : changed ? "a change starts a ramp"
                        : "no change");

      a_next_weights: assert property (@(posedge clk) disable iff (!rst_n)
          check_pass |-> slot_weight[output_idx] == expected_weight)
        else $error("output %0d: weights %0d %0d %0d after the pass from %0d %0d %0d at step",
                    output_idx, slot_weight[output_idx][0], slot_weight[output_idx][1],
                    slot_weight[output_idx][2], seen_weight_q[0], seen_weight_q[1],
                    seen_weight_q[2], " %0d, expected %0d %0d %0d (%s)", seen_step_q,
                    expected_weight[0], expected_weight[1], expected_weight[2],
                    cut ? "cut" : !changed ? "ramp step" : evicting ? "ramp start, eviction"
                        : "ramp start");

      // The start weights of a change, and those a ramp step keeps; an output
      // at rest without a change is not written.
      a_next_start_weights: assert property (@(posedge clk) disable iff (!rst_n)
          check_pass && (changed || seen_step_q != LAST_STEP) |->
              start_weight[output_idx] == expected_start)
        else $error("output %0d: start weights %0d %0d %0d after the pass, expected %0d %0d %0d",
                    output_idx, start_weight[output_idx][0], start_weight[output_idx][1],
                    start_weight[output_idx][2], expected_start[0], expected_start[1],
                    expected_start[2]);

      // The engine reads the bypass bit of the tick edge.
      a_bypass_registered: assert property (@(posedge clk) disable iff (!rst_n)
          tick_seen_q |-> bypass_q[output_idx] == seen_bypass_q)
        else $error("output %0d: bypass_q %0b, the pin was %0b at the last tick edge",
                    output_idx, bypass_q[output_idx], seen_bypass_q);
      // verilog_format: on

      // Slot roles of every change the engine writes, checked on the clock after
      // this output's write against the state just before it (slot codes,
      // weights, target) and the active entry's code: the slot that receives
      // the new source, the slot evicted and the slot that takes the evicted
      // weight, each exactly one slot, the lowest number on a tie. A cut
      // chooses as a ramp does. The written result is visible only on the
      // clock after the write, so the check of the last output of a pass falls
      // one clock after the settle point.
      entry_t                                        active_code_q;
      logic                                          choice_due;
      logic                                          choice_evicts;
      logic   [      N_SLOTS-1:0]                    before_holds;
      logic   [      N_SLOTS-1:0]                    before_silent;
      logic   [      N_SLOTS-1:0]                    first_holding;
      logic   [      N_SLOTS-1:0]                    first_silent;
      logic   [      N_SLOTS-1:0]                    before_lightest;
      logic   [      N_SLOTS-1:0]                    before_heaviest_other;
      logic   [SLOT_WEIGHT_W-1:0]                    evicted_weight;
      logic   [      N_SLOTS-1:0]                    expected_receiver;
      logic   [      N_SLOTS-1:0]                    expected_evicted;
      logic   [      N_SLOTS-1:0]                    expected_heir;
      logic   [      N_SLOTS-1:0][SLOT_WEIGHT_W-1:0] expected_choice_start;
      // What the write did, slot by slot.
      logic   [      N_SLOTS-1:0]                    written_receiver;
      logic   [      N_SLOTS-1:0]                    written_code_changed;
      logic   [      N_SLOTS-1:0]                    written_evicted;
      logic   [      N_SLOTS-1:0]                    written_heir;
      logic   [      N_SLOTS-1:0]                    written_loss;

      always_ff @(posedge clk) begin
        active_code_q <= active_code;
      end

      always_comb begin
        // A change: the active entry's code differs from the target's code.
        choice_due = write_slot_q && (active_code_q != slot_code_q[target_slot_q]);
        for (int unsigned slot = 0; slot < N_SLOTS; slot++) begin
          before_holds[slot]  = (slot_code_q[slot] == active_code_q);
          before_silent[slot] = (slot_weight_q[slot] == '0);
        end
        // Lowest number first: a slot is first if no lower slot qualifies.
        for (int unsigned slot = 0; slot < N_SLOTS; slot++) begin
          first_holding[slot] = before_holds[slot];
          first_silent[slot]  = before_silent[slot];
          for (int unsigned rival = 0; rival < slot; rival++) begin
            if (before_holds[rival]) begin
              first_holding[slot] = 1'b0;
            end
            if (before_silent[rival]) begin
              first_silent[slot] = 1'b0;
            end
          end
        end
        // The lightest slot: strictly lighter than every lower slot and no
        // heavier than every higher one, so a tie goes to the lowest number.
        for (int unsigned slot = 0; slot < N_SLOTS; slot++) begin
          before_lightest[slot] = 1'b1;
          for (int unsigned rival = 0; rival < N_SLOTS; rival++) begin
            if ((rival < slot && slot_weight_q[slot] >= slot_weight_q[rival])
                || (rival > slot && slot_weight_q[slot] > slot_weight_q[rival])) begin
              before_lightest[slot] = 1'b0;
            end
          end
        end
        // The heaviest of the two others: strictly heavier than a lower rival
        // and no lighter than a higher one, the lightest slot left out.
        for (int unsigned slot = 0; slot < N_SLOTS; slot++) begin
          before_heaviest_other[slot] = !before_lightest[slot];
          for (int unsigned rival = 0; rival < N_SLOTS; rival++) begin
            if (rival != slot && !before_lightest[rival]
                && ((rival < slot && slot_weight_q[slot] <= slot_weight_q[rival])
                    || (rival > slot && slot_weight_q[slot] < slot_weight_q[rival]))) begin
              before_heaviest_other[slot] = 1'b0;
            end
          end
        end
        evicted_weight = '0;
        for (int unsigned slot = 0; slot < N_SLOTS; slot++) begin
          if (before_lightest[slot]) begin
            evicted_weight = slot_weight_q[slot];
          end
        end
        // Rule 1: the lowest slot already holding the new code; rule 2: the
        // lowest slot of weight 0; rule 3: eviction of the lightest slot.
        choice_evicts = (before_holds == '0) && (before_silent == '0);
        expected_receiver = (before_holds != '0) ? first_holding
            : (before_silent != '0) ? first_silent : before_lightest;
        expected_evicted = choice_evicts ? before_lightest : '0;
        expected_heir = choice_evicts ? before_heaviest_other : '0;
        for (int unsigned slot = 0; slot < N_SLOTS; slot++) begin
          if (expected_receiver[slot]) begin
            expected_choice_start[slot] = '0;
          end else if (expected_heir[slot]) begin
            expected_choice_start[slot] = slot_weight_q[slot] + evicted_weight;
          end else begin
            expected_choice_start[slot] = slot_weight_q[slot];
          end
        end
        for (int unsigned slot = 0; slot < N_SLOTS; slot++) begin
          written_receiver[slot] = (target_slot[output_idx] == SLOT_IDX_W'(slot));
          written_code_changed[slot] = (slot_code[output_idx][slot] != slot_code_q[slot]);
          // A slot that carried weight and was given another source is evicted.
          written_evicted[slot] = written_code_changed[slot] && !before_silent[slot];
          // Among the other slots: one that starts above its weight took evicted
          // weight, one that starts below lost weight.
          written_heir[slot] = !written_receiver[slot]
              && (start_weight[output_idx][slot] > slot_weight_q[slot]);
          written_loss[slot] = !written_receiver[slot]
              && (start_weight[output_idx][slot] < slot_weight_q[slot]);
        end
      end

      // verilog_format: off
      a_choice_one_receiver: assert property (@(posedge clk) disable iff (!rst_n)
          choice_due |->
              $onehot(written_receiver)
              && (written_code_changed & ~written_receiver) == '0
              && slot_code[output_idx][target_slot[output_idx]] == active_code_q)
        else $error("output %0d: a change to code %0h wrote target slot %0d with code %0h and",
                    output_idx, active_code_q, target_slot[output_idx],
                    slot_code[output_idx][target_slot[output_idx]],
                    " changed the codes of slots %b (bits of slots 2..0): exactly one slot, the",
                    written_code_changed, " target, takes the new source");

      a_choice_receiver: assert property (@(posedge clk) disable iff (!rst_n)
          choice_due |-> written_receiver == expected_receiver)
        else $error("output %0d: a change to code %0h from codes %0h %0h %0h, weights",
                    output_idx, active_code_q, slot_code_q[0], slot_code_q[1], slot_code_q[2],
                    " %0d %0d %0d chose slots %b (bits of slots 2..0), the specification's %0s",
                    slot_weight_q[0], slot_weight_q[1], slot_weight_q[2], written_receiver,
                    (before_holds != '0) ? "lowest slot holding the new code"
                        : (before_silent != '0) ? "lowest slot of weight 0"
                        : "lightest slot (lowest number on a tie)", " gives %b",
                    expected_receiver);

      a_choice_one_evicted: assert property (@(posedge clk) disable iff (!rst_n)
          choice_due && choice_evicts |-> $onehot(written_evicted))
        else $error("output %0d: eviction from weights %0d %0d %0d evicted slots %b (bits of",
                    output_idx, slot_weight_q[0], slot_weight_q[1], slot_weight_q[2],
                    written_evicted, " slots 2..0), not exactly one slot");

      a_choice_evicted: assert property (@(posedge clk) disable iff (!rst_n)
          choice_due |-> written_evicted == expected_evicted)
        else $error("output %0d: a change from weights %0d %0d %0d evicted slots %b (bits of",
                    output_idx, slot_weight_q[0], slot_weight_q[1], slot_weight_q[2],
                    written_evicted, " slots 2..0), expected %b", expected_evicted,
                    " (the lightest slot, lowest number on a tie, and only when no slot holds",
                    " the new code or has weight 0)");

      a_choice_one_heir: assert property (@(posedge clk) disable iff (!rst_n)
          choice_due && choice_evicts |-> $onehot(written_heir) && written_loss == '0)
        else $error("output %0d: eviction from weights %0d %0d %0d gave the evicted weight to",
                    output_idx, slot_weight_q[0], slot_weight_q[1], slot_weight_q[2],
                    " slots %b and took weight from slots %b (bits of slots 2..0): exactly one",
                    written_heir, written_loss, " slot takes it and no other slot loses weight");

      a_choice_heir: assert property (@(posedge clk) disable iff (!rst_n)
          choice_due |-> written_heir == expected_heir)
        else $error("output %0d: a change from weights %0d %0d %0d gave evicted weight to slots",
                    output_idx, slot_weight_q[0], slot_weight_q[1], slot_weight_q[2],
                    " %b (bits of slots 2..0), expected %b (the heaviest of the two others,",
                    written_heir, expected_heir, " lowest number on a tie, only at an eviction)");

      a_choice_start_weights: assert property (@(posedge clk) disable iff (!rst_n)
          choice_due |-> start_weight[output_idx] == expected_choice_start)
        else $error("output %0d: a change from weights %0d %0d %0d wrote start weights",
                    output_idx, slot_weight_q[0], slot_weight_q[1], slot_weight_q[2],
                    " %0d %0d %0d, expected %0d %0d %0d", start_weight[output_idx][0],
                    start_weight[output_idx][1], start_weight[output_idx][2],
                    expected_choice_start[0], expected_choice_start[1], expected_choice_start[2]);
      // verilog_format: on
    end else begin : gen_hard_cut
      entry_t in_force_q;

      // A hard cut never ramps.
      assign ramps_after_tick[output_idx] = 1'b0;

      always_ff @(posedge clk) begin
        if (sample_tick) begin
          in_force_q <= in_force_code;
        end
      end

      // verilog_format: off
      // Slot 0 is always the target; the two others stay silent at weight 0.
      a_cut_others_silent: assert property (@(posedge clk) disable iff (!rst_n)
          target_slot[output_idx] == RESET_TARGET_SLOT
          && slot_code[output_idx][N_SLOTS-1:1] == {(N_SLOTS - 1) {CODE_SILENCE}}
          && weight_other[output_idx] == '0
          && code_other[output_idx] == {N_OTHER_SLOTS{CODE_SILENCE}})
        else $error("output %0d: hard cut presents another slot", output_idx);

      // The code loaded at a tick edge is that of the entry in force after it.
      a_cut_loads_in_force: assert property (@(posedge clk) disable iff (!rst_n)
          tick_q |-> code_target[output_idx] == in_force_q)
        else $error("output %0d: hard cut loaded %0h at the tick edge, the entry in force gives %0h",
                    output_idx, code_target[output_idx], in_force_q);
      // verilog_format: on
    end
  end

  // verilog_format: off
  // xfade_active is formed at the tick edge; once the pass has settled it says
  // whether some output is mid-ramp.
  a_xfade_active_on_ticks: assert property (@(posedge clk) disable iff (!rst_n)
      !reset_seen_q && !tick_q |-> xfade_active == xfade_active_q)
    else $error("xfade_active moved without a tick edge");

  a_xfade_active_formed: assert property (@(posedge clk) disable iff (!rst_n)
      tick_q |-> xfade_active == xfade_active_expected_q)
    else $error("xfade_active %0b after the tick edge, the state there gives %0b", xfade_active,
                xfade_active_expected_q);

  a_xfade_active_mid_ramp: assert property (@(posedge clk) disable iff (!rst_n)
      settled |-> xfade_active == (mid_ramp != '0))
    else $error("xfade_active %0b while the outputs mid-ramp are %0h", xfade_active, mid_ramp);

  a_outputs_known: assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({code_target, code_other, weight_other, xfade_active}))
    else $error("crossfade control output unknown out of reset");

  // Take control's contract on the commit bus, on which the entry in force
  // after a tick edge depends.
  a_commit_is_tick_and_pending: assert property (@(posedge clk) disable iff (!rst_n)
      commit == (sample_tick && pending))
    else $error("commit %0b with sample_tick %0b and pending %0b", commit, sample_tick, pending);

  a_bypass_known_at_tick: assert property (@(posedge clk) disable iff (!rst_n)
      sample_tick |-> !$isunknown(xfade_bypass))
    else $error("xfade_bypass unknown at a tick edge");

  a_bypass_q_known: assert property (@(posedge clk) disable iff (!rst_n)
      tick_seen_q |-> !$isunknown(bypass_q))
    else $error("bypass_q unknown after a tick edge");
  // verilog_format: on

endmodule

bind ss_xfade_ctrl ss_xfade_ctrl_checker #(
    .N_OUTPUTS(N_OUTPUTS),
    .XFADE_LEN(XFADE_LEN)
) u_ss_xfade_ctrl_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .sample_tick (sample_tick),
    .xfade_bypass(xfade_bypass),
    .commit      (commit_bus.commit),
    .pending     (commit_bus.pending),
    .shadow_entry(commit_bus.shadow_entry),
    .active_entry(commit_bus.active_entry),
    .code_target (mix_bus.code_target),
    .code_other  (mix_bus.code_other),
    .weight_other(mix_bus.weight_other),
    .xfade_active(xfade_active),
    .slot_code   (slot_code),
    .slot_weight (slot_weight),
    .target_slot (target_slot),
    .ramp_step   (ramp_step),
    .start_weight(start_weight),
    .bypass_q    (bypass_q)
);
