// Assertions on ss_take_ctrl: commit on ticks with a valid shadow, the commits
// and take_late that the ordering of takes and fetches calls for, the fetch
// handshake with the fetch unit, and the take status pulses. Bound to ss_take_ctrl.
module ss_take_ctrl_checker (
    input logic clk,
    input logic rst_n,
    input logic sample_tick,
    input logic fetch,
    input logic take,
    input logic accept,
    input logic start,
    input logic done,
    input logic err,
    input logic commit,
    input logic shadow_valid,
    input logic fetch_busy,
    input logic take_done,
    input logic take_late,
    input logic take_pending,
    input logic pending_late,
    input logic take_held,
    input logic fetch_waiting
);

  // An accepted fetch that has not been started yet; each accept allows one start.
  logic start_owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_owed <= 1'b0;
    end else if (accept) begin
      start_owed <= 1'b1;
    end else if (start) begin
      start_owed <= 1'b0;
    end
  end

  // The take ordering as seen from the ports: a fetch is accepted on a clock
  // that samples fetch while fetch_busy is low, and is in progress from that
  // clock through its done. A take outside a fetch with the shadow valid waits
  // for the next tick on a later clock (or joins the take applied or pending
  // on that clock); one with the shadow invalid is ignored. A take in a fetch
  // is held: the done of an accepted salvo makes it pending and late, the done
  // of a rejected one drops it.
  logic expect_pending_q;
  logic expect_late_q;
  logic expect_held_q;
  logic expect_commit_q;
  logic expect_take_late_q;
  logic fetch_in_progress;
  logic expect_commit;
  logic held_now;
  logic held_promoted;
  logic expect_pending;

  // Accepted on this clock, or accepted earlier and not yet past its done.
  assign fetch_in_progress = fetch || fetch_busy;
  assign expect_commit = sample_tick && expect_pending_q;
  assign held_now = expect_held_q || (take && fetch_in_progress);
  assign held_promoted = held_now && done && !err;
  assign expect_pending = held_promoted
      || (expect_pending_q && !expect_commit)
      || (take && !fetch_in_progress && shadow_valid && !expect_commit);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_pending_q   <= 1'b0;
      expect_late_q      <= 1'b0;
      expect_held_q      <= 1'b0;
      expect_commit_q    <= 1'b0;
      expect_take_late_q <= 1'b0;
    end else begin
      expect_pending_q   <= expect_pending;
      expect_late_q      <= held_promoted || (expect_late_q && expect_pending_q && !expect_commit);
      expect_held_q      <= held_now && !done;
      expect_commit_q    <= expect_commit;
      expect_take_late_q <= expect_commit && expect_late_q;
    end
  end

  // verilog_format: off
  a_commit_on_tick: assert property (@(posedge clk) disable iff (!rst_n)
      commit |-> sample_tick)
    else $error("commit without sample_tick");

  a_commit_valid_shadow: assert property (@(posedge clk) disable iff (!rst_n)
      commit |-> shadow_valid)
    else $error("commit with the shadow invalid");

  // A pending take must keep a valid shadow until it is applied.
  a_pending_valid_shadow: assert property (@(posedge clk) disable iff (!rst_n)
      take_pending |-> shadow_valid)
    else $error("take pending with the shadow invalid");

  a_take_done_pulse: assert property (@(posedge clk) disable iff (!rst_n)
      take_done |=> !take_done)
    else $error("take_done longer than one clock");

  a_take_late_with_done: assert property (@(posedge clk) disable iff (!rst_n)
      take_late |-> take_done)
    else $error("take_late without take_done");

  a_pending_late_pending: assert property (@(posedge clk) disable iff (!rst_n)
      pending_late |-> take_pending)
    else $error("pending_late without a pending take");

  // Commit on a tick only when a take is pending, and on every tick that finds one.
  a_commit_when_ordered: assert property (@(posedge clk) disable iff (!rst_n)
      commit == expect_commit)
    else $error("commit %0b with sample_tick %0b, the take ordering has a take pending %0b", commit,
                sample_tick, expect_pending_q);

  a_take_done_when_ordered: assert property (@(posedge clk) disable iff (!rst_n)
      take_done == expect_commit_q && take_late == expect_take_late_q)
    else $error("take_done %0b take_late %0b, the take ordering gives %0b %0b", take_done,
                take_late, expect_commit_q, expect_take_late_q);

  // One start per accepted fetch, and never before the pending take is applied.
  a_start_after_accept: assert property (@(posedge clk) disable iff (!rst_n)
      start |-> start_owed && !accept)
    else $error("fetch start without an accepted fetch");

  a_no_start_while_pending: assert property (@(posedge clk) disable iff (!rst_n)
      start |-> !take_pending)
    else $error("fetch started while a take is pending");

  a_start_pulse: assert property (@(posedge clk) disable iff (!rst_n)
      start |=> !start)
    else $error("start longer than one clock");

  a_waiting_for_pending: assert property (@(posedge clk) disable iff (!rst_n)
      fetch_waiting |-> take_pending && fetch_busy && start_owed)
    else $error("fetch waiting with no pending take or no accepted fetch");

  a_start_after_commit: assert property (@(posedge clk) disable iff (!rst_n)
      fetch_waiting && commit |=> start)
    else $error("waiting fetch not started after the pending take was applied");

  a_start_after_accept_idle: assert property (@(posedge clk) disable iff (!rst_n)
      accept && !(take_pending && !sample_tick) |=> start)
    else $error("fetch accepted with no take pending not started on the next clock");

  // fetch_busy rises on the clock after a fetch that found it low, and only then.
  a_fetch_accepted_when_idle: assert property (@(posedge clk) disable iff (!rst_n)
      fetch && !fetch_busy |=> fetch_busy)
    else $error("fetch sampled while fetch_busy was low not accepted");

  a_busy_rises_after_fetch: assert property (@(posedge clk) disable iff (!rst_n)
      $rose(fetch_busy) && $past(rst_n) |-> $past(fetch))
    else $error("fetch_busy rose without a fetch on the clock before");

  a_busy_after_accept: assert property (@(posedge clk) disable iff (!rst_n)
      accept |=> fetch_busy)
    else $error("fetch_busy not set after accept");

  a_busy_until_done: assert property (@(posedge clk) disable iff (!rst_n)
      fetch_busy && !done |=> fetch_busy)
    else $error("fetch_busy fell without done");

  a_busy_ends_at_done: assert property (@(posedge clk) disable iff (!rst_n)
      done |=> !fetch_busy)
    else $error("fetch_busy still high after done");

  a_busy_only_after_accept: assert property (@(posedge clk) disable iff (!rst_n)
      !fetch_busy && !accept |=> !fetch_busy)
    else $error("fetch_busy rose without accept");

  a_done_while_busy: assert property (@(posedge clk) disable iff (!rst_n)
      done |-> fetch_busy && !start_owed && !start)
    else $error("done outside a started fetch");

  a_done_pulse: assert property (@(posedge clk) disable iff (!rst_n)
      done |=> !done)
    else $error("done longer than one clock");

  a_err_with_done: assert property (@(posedge clk) disable iff (!rst_n)
      err |-> done)
    else $error("err without done");

  // shadow_valid rises with an accepted salvo's done, so a held take that
  // turns pending there always has a valid shadow to apply.
  a_accepted_salvo_valid: assert property (@(posedge clk) disable iff (!rst_n)
      done && !err |-> shadow_valid)
    else $error("done of an accepted salvo with the shadow invalid");

  a_no_pending_at_done: assert property (@(posedge clk) disable iff (!rst_n)
      done |-> !take_pending)
    else $error("a take pending at the end of a fetch");

  a_held_in_fetch: assert property (@(posedge clk) disable iff (!rst_n)
      take_held |-> fetch_busy)
    else $error("take held outside a fetch");

  a_state_known: assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({accept, start, commit, fetch_busy, take_done, take_late}))
    else $error("take control output unknown out of reset");
  // verilog_format: on

endmodule

bind ss_take_ctrl ss_take_ctrl_checker u_ss_take_ctrl_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .sample_tick  (sample_tick),
    .fetch        (fetch),
    .take         (take),
    .accept       (fetch_ctrl.accept),
    .start        (fetch_ctrl.start),
    .done         (fetch_ctrl.done),
    .err          (fetch_ctrl.err),
    .commit       (commit_bus.commit),
    .shadow_valid (commit_bus.shadow_valid),
    .fetch_busy   (fetch_busy),
    .take_done    (take_done),
    .take_late    (take_late),
    .take_pending (take_pending),
    .pending_late (pending_late),
    .take_held    (take_held),
    .fetch_waiting(fetch_waiting)
);
