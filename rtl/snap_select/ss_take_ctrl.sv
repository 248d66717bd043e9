// snap-select take control: orders fetch and take requests, issues the fetch
// start, holds takes given during a fetch, and raises the commit that copies
// the shadow table into the active table on a sample tick.
module ss_take_ctrl (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 sample_tick,
    input  logic                 fetch,
    input  logic                 take,
           ss_fetch_ctrl_if.ctrl fetch_ctrl,
           ss_commit_if.ctrl     commit_bus,
    output logic                 fetch_busy,
    output logic                 take_done,
    output logic                 take_late
);

  // A fetch request is accepted only while no fetch is in progress.
  logic fetch_accept;
  // From the accepting clock through the clock of the fetch's done.
  logic in_fetch;
  // The held take (or one given on the done clock) turns pending when the salvo is accepted.
  logic held_to_pending;
  // A pending take that this clock does not commit keeps a new fetch waiting.
  logic start_blocked;
  logic fetch_requested;
  logic commit;

  // Accepted fetch whose start waits for the pending take to be applied.
  logic fetch_waiting;
  logic fetch_start;
  // Take waiting for a tick to apply the current shadow.
  logic take_pending;
  // The pending take had been held for a fetch.
  logic pending_late;
  // Take given during a fetch, waiting for that fetch to end.
  logic take_held;

  assign fetch_accept = fetch && !fetch_busy;
  assign in_fetch = fetch_accept || fetch_busy;
  assign held_to_pending = fetch_ctrl.done && !fetch_ctrl.err && (take_held || take);
  assign fetch_requested = fetch_accept || fetch_waiting;

  // sample_tick is a late-arriving pin and commit fans out to every table entry
  // and to crossfade control: one gate from the pin, every other term a register.
  assign commit = sample_tick && take_pending;
  assign start_blocked = take_pending && !sample_tick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_busy <= 1'b0;
    end else if (fetch_busy) begin
      fetch_busy <= !fetch_ctrl.done;
    end else begin
      fetch_busy <= fetch_accept;
    end
  end

  // The pending take must apply the shadow it was given, so a fetch accepted
  // while a take is pending starts only after that take has been committed.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_waiting <= 1'b0;
      fetch_start   <= 1'b0;
    end else begin
      fetch_waiting <= fetch_requested && start_blocked;
      fetch_start   <= fetch_requested && !start_blocked;
    end
  end

  // Held takes wait for the new salvo; a rejected salvo drops them.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_held <= 1'b0;
    end else if (fetch_ctrl.done) begin
      take_held <= 1'b0;
    end else if (take && in_fetch) begin
      take_held <= 1'b1;
    end
  end

  // A take on the commit clock merges into the take being applied, since both
  // refer to the same shadow; a take with no valid shadow outside a fetch is
  // ignored.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_pending <= 1'b0;
      pending_late <= 1'b0;
    end else if (take_pending) begin
      take_pending <= !sample_tick;
      pending_late <= pending_late && !sample_tick;
    end else begin
      take_pending <= held_to_pending || (take && !in_fetch && commit_bus.shadow_valid);
      pending_late <= held_to_pending;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_done <= 1'b0;
      take_late <= 1'b0;
    end else begin
      take_done <= commit;
      take_late <= commit && pending_late;
    end
  end

  assign fetch_ctrl.accept  = fetch_accept;
  assign fetch_ctrl.start   = fetch_start;
  assign commit_bus.commit  = commit;
  assign commit_bus.pending = take_pending;

endmodule
