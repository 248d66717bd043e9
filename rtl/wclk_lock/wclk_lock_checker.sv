// Assertions on the wclk_lock top level: sample_tick only while enabled and
// one clock wide, the tick spacing and gap guarantees, the first tick after
// enabling, one tick per period in LOCKED and HOLDOVER, the stretched interval
// at a loss, the first fire after a reference, the state outputs, period and
// rate, and the error pulses. Bound to wclk_lock.
module wclk_lock_checker #(
    parameter  int unsigned CLK_FREQ_HZ     = 300_000_000,
    parameter  int unsigned NOMINAL_RATE_HZ = 48_000,
    parameter  int unsigned TOLERANCE       = 8,
    parameter  int unsigned PERIOD_W        = 16,
    localparam int unsigned FRAC_W          = 8,
    localparam int unsigned AVG_W           = PERIOD_W + FRAC_W
) (
    input logic                clk,
    input logic                rst_n,
    input logic                enable,
    input logic                sample_tick,
    input logic [         2:0] lock_state,
    input logic                locked,
    input logic                holdover,
    input logic [   AVG_W-1:0] period,
    input logic [         2:0] rate,
    input logic                err_glitch,
    input logic                err_window,
    input logic                err_range,
    input logic                err_missing,
    input logic [PERIOD_W-1:0] tick_period_int,
    input logic                run,
    input logic                accept,
    input logic                lock_edge,
    input logic                fire,
    input logic [PERIOD_W-1:0] avg_int,
    input logic [PERIOD_W-1:0] half_period
);

  localparam logic [2:0] OFF = 3'd0;
  localparam logic [2:0] FREERUN = 3'd1;
  localparam logic [2:0] ACQUIRE = 3'd2;
  localparam logic [2:0] LOCKED = 3'd3;
  localparam logic [2:0] HOLDOVER = 3'd4;
  localparam int unsigned MIN_TICK_SPACING = 64;
  localparam longint unsigned NOM_FX =
      (64'(CLK_FREQ_HZ) * (64'd1 << FRAC_W) + 64'(NOMINAL_RATE_HZ / 2)) / 64'(NOMINAL_RATE_HZ);
  localparam int unsigned NOM_INT = 32'(NOM_FX >> FRAC_W);
  localparam int unsigned COUNT_MAX = 32'h7fff_ffff;
  localparam int unsigned WINDOW_MARGIN = 2;
  localparam int unsigned TOL_SHIFT = 10;

  logic [2:0] prev_state;
  logic enabling;
  // Cycles since the last tick (1 in the cycle after it); a tick since reset.
  int unsigned gap;
  logic have_tick;
  // The first tick after enabling is owed: cycles since the enabling edge.
  logic first_pending;
  int unsigned since_enable;
  // A_int + W by the window formulas from this cycle's average, and its value for the
  // reference in force (the last accepted edge or lock edge): taken in the cycle after that
  // edge, the first to show its update of the average, so that it is the settled bound and
  // never the window registers' value while they follow the update.
  int unsigned a_int;
  int unsigned spec_win_hi;
  int unsigned ref_win_hi_q;
  int unsigned ref_win_hi;
  // The interval since the last tick while enabled: the flywheel's own interval from the
  // earlier tick (A_int + W of the reference when that tick followed an accepted edge or the
  // lock edge, which re-phase the flywheel to the window close; P_int + 1 when it followed a
  // fire, a step), the bound from the earlier tick (P_int + 1, or A_int + W of the reference
  // in force when the earlier tick was in LOCKED), and a lock edge in it (its tick skipped)
  // with that edge's A_int >> 1; the lock edge was in the cycle before.
  logic in_interval;
  int unsigned fly_limit;
  int unsigned start_limit;
  logic lock_in;
  int unsigned lock_half;
  logic lock_decided;
  int unsigned stretch_limit;
  int unsigned gap_limit;
  // Cycles since the last accepted edge or lock edge (1 in the cycle after it), and that
  // the flywheel has not fired since it while running.
  int unsigned since_ref;
  logic ref_open;
  // The last state before ACQUIRE was HOLDOVER.
  logic origin_holdover;
  // The last tick followed a reference (an accepted edge or the lock edge).
  logic ref_decided;
  logic last_tick_ref;
  logic boundary;
  int unsigned p_int;
  // P_int of the cycle before, and the smaller of the two: a lock edge that
  // falls on a flywheel tick gives that tick at the old period.
  int unsigned p_int_prev;
  int unsigned p_int_min;

  assign p_int = 32'(tick_period_int);
  assign p_int_min = (p_int_prev < p_int) ? p_int_prev : p_int;
  assign enabling = lock_state == FREERUN && prev_state == OFF;
  assign a_int = 32'(avg_int);
  assign spec_win_hi = a_int + WINDOW_MARGIN + ((a_int * TOLERANCE) >> TOL_SHIFT);
  assign ref_win_hi = ref_decided ? spec_win_hi : ref_win_hi_q;
  // Across a skipped lock-edge tick the bound is A_int >> 1 before the lock edge plus
  // A_int + W after it; a lock-edge tick that is made ends an interval of the flywheel's.
  assign stretch_limit = lock_half + ref_win_hi;
  assign gap_limit = (lock_in && !(lock_decided && sample_tick)) ? stretch_limit : start_limit;
  // A period of LOCKED ends at an accepted edge or a window close, one of HOLDOVER at a fire.
  assign boundary = run && ((lock_state == LOCKED && (accept || fire)) || (lock_state == HOLDOVER && fire));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_state <= OFF;
      p_int_prev <= 0;
      gap <= 0;
      have_tick <= 1'b0;
      first_pending <= 1'b0;
      since_enable <= 0;
      in_interval <= 1'b0;
      fly_limit <= 0;
      start_limit <= 0;
      ref_win_hi_q <= 0;
      lock_in <= 1'b0;
      lock_half <= 0;
      origin_holdover <= 1'b0;
      ref_decided <= 1'b0;
      lock_decided <= 1'b0;
      last_tick_ref <= 1'b0;
      since_ref <= 0;
      ref_open <= 1'b0;
    end else begin
      prev_state   <= lock_state;
      p_int_prev   <= p_int;
      ref_decided  <= accept || lock_edge;
      lock_decided <= lock_edge;
      ref_win_hi_q <= ref_win_hi;
      if (sample_tick) begin
        gap <= 1;
        have_tick <= 1'b1;
        last_tick_ref <= ref_decided;
      end else if (gap < COUNT_MAX) begin
        gap <= gap + 1;
      end
      if (lock_state == OFF) begin
        last_tick_ref <= 1'b0;
      end
      if (lock_state == OFF || sample_tick || lock_edge) begin
        first_pending <= 1'b0;
      end else if (enabling) begin
        first_pending <= 1'b1;
      end
      if (enabling) begin
        since_enable <= 1;
      end else if (since_enable < COUNT_MAX) begin
        since_enable <= since_enable + 1;
      end
      if (lock_state == OFF) begin
        in_interval <= 1'b0;
        lock_in <= 1'b0;
      end else if (sample_tick) begin
        in_interval <= 1'b1;
        fly_limit <= ref_decided ? ref_win_hi : p_int + 1;
        start_limit <= (lock_state == LOCKED) ? ref_win_hi : p_int + 1;
        lock_in <= lock_edge;
        lock_half <= 32'(half_period);
      end else begin
        if (lock_edge) begin
          lock_in   <= 1'b1;
          lock_half <= 32'(half_period);
        end
      end
      if (lock_state != ACQUIRE) begin
        origin_holdover <= lock_state == HOLDOVER;
      end
      if (run && (accept || lock_edge)) begin
        since_ref <= 1;
      end else if (since_ref < COUNT_MAX) begin
        since_ref <= since_ref + 1;
      end
      if (!run) begin
        ref_open <= 1'b0;
      end else if (accept || lock_edge) begin
        ref_open <= 1'b1;
      end else if (fire) begin
        ref_open <= 1'b0;
      end
    end
  end

  // verilog_format: off
  a_reset_values: assert property (@(posedge clk) disable iff (!rst_n)
      !$past(rst_n) |-> lock_state == OFF && !locked && !holdover && period == '0 && rate == '0
          && !sample_tick && !err_glitch && !err_window && !err_range && !err_missing)
    else $error("outputs not at their reset values after reset");

  a_state_legal: assert property (@(posedge clk) disable iff (!rst_n)
      lock_state inside {OFF, FREERUN, ACQUIRE, LOCKED, HOLDOVER})
    else $error("lock_state %0d is not a lock state", lock_state);

  a_tick_pulse: assert property (@(posedge clk) disable iff (!rst_n)
      sample_tick |=> !sample_tick)
    else $error("sample_tick high in two consecutive cycles");

  a_tick_enabled: assert property (@(posedge clk) disable iff (!rst_n)
      sample_tick |-> $past(rst_n) && $past(enable) && $past(lock_state) != OFF)
    else $error("sample_tick after reset, while OFF or after an edge that sampled enable low");

  a_tick_spacing: assert property (@(posedge clk) disable iff (!rst_n)
      sample_tick && have_tick |-> gap >= MIN_TICK_SPACING)
    else $error("ticks %0d clocks apart, fewer than %0d", gap, MIN_TICK_SPACING);

  a_tick_half_period: assert property (@(posedge clk) disable iff (!rst_n)
      sample_tick && have_tick |-> 2 * gap >= p_int_min)
    else $error("ticks %0d clocks apart, less than half of P_int %0d", gap, p_int_min);

  a_first_tick: assert property (@(posedge clk) disable iff (!rst_n)
      sample_tick && first_pending |-> since_enable == NOM_INT)
    else $error("first tick %0d clocks after enabling, NOM_INT is %0d", since_enable, NOM_INT);

  a_first_tick_due: assert property (@(posedge clk) disable iff (!rst_n)
      first_pending && since_enable == NOM_INT && lock_state != OFF |-> sample_tick)
    else $error("no tick NOM_INT = %0d clocks after enabling", NOM_INT);

  // P_int + 1 after a tick outside LOCKED, A_int + W of the reference in force after one in
  // LOCKED, (A_int >> 1) + A_int + W across a skipped lock-edge tick.
  a_gap_bound: assert property (@(posedge clk) disable iff (!rst_n)
      in_interval && lock_state != OFF |-> gap <= gap_limit)
    else $error("%0d clocks without a tick in state %0d, the bound is %0d", gap, lock_state,
                gap_limit);

  a_tick_per_period: assert property (@(posedge clk) disable iff (!rst_n)
      boundary |=> sample_tick)
    else $error("no tick for an accepted edge or a close in state %0d", $past(lock_state));

  a_tick_only_per_period: assert property (@(posedge clk) disable iff (!rst_n)
      sample_tick && $past(lock_state) inside {LOCKED, HOLDOVER} |-> $past(boundary))
    else $error("a tick in state %0d without an accepted edge or a close", $past(lock_state));

  // A lock edge's tick shortens the interval to since_tick + 1: at least (A_int >> 1) + 1
  // and at most the flywheel's own interval; a lock edge that falls on a fire makes that
  // fire's tick, a whole flywheel interval after the last, however short.
  a_lock_tick_shortened: assert property (@(posedge clk) disable iff (!rst_n)
      sample_tick && $past(lock_edge) && in_interval
          |-> (gap >= 32'($past(half_period)) + 1 || ($past(fire) && gap + 1 >= fly_limit))
          && gap <= fly_limit)
    else $error("lock-edge tick %0d clocks after the last, A_int >> 1 is %0d, the flywheel's %0d",
                gap, $past(half_period), fly_limit);

  // The first missing edge after a reference: the interval is stretched to A_int + W, the
  // settled bound of that reference.
  a_missing_stretch: assert property (@(posedge clk) disable iff (!rst_n)
      sample_tick && err_missing && last_tick_ref && have_tick |-> gap == ref_win_hi)
    else $error("missing-edge tick %0d clocks after the reference's, A_int + W is %0d", gap,
                ref_win_hi);

  // The first fire after a reference comes A_int + W of that reference after it, and no
  // fire comes before, whatever the state in between: the window close in LOCKED, the first
  // fire of a HOLDOVER (and of its ACQUIRE) entered before that close, even by a loss within
  // the cycles in which the window registers still follow the reference's update.
  a_first_fire: assert property (@(posedge clk) disable iff (!rst_n)
      run && ref_open |-> fire == (since_ref == ref_win_hi))
    else $error("fire %0b %0d clocks after the reference in state %0d, A_int + W is %0d", fire,
                since_ref, lock_state, ref_win_hi);

  a_locked: assert property (@(posedge clk) disable iff (!rst_n)
      locked == (lock_state == LOCKED))
    else $error("locked %0b in state %0d", locked, lock_state);

  a_holdover: assert property (@(posedge clk) disable iff (!rst_n)
      holdover == (lock_state == HOLDOVER || (lock_state == ACQUIRE && origin_holdover)))
    else $error("holdover %0b in state %0d (ACQUIRE from HOLDOVER %0b)", holdover, lock_state,
                origin_holdover);

  a_period_unreported: assert property (@(posedge clk) disable iff (!rst_n)
      !$past(locked || holdover) |-> period == '0 && rate == '0)
    else $error("period %0d rate %0d with neither locked nor holdover the cycle before", period,
                rate);

  a_rate_with_period: assert property (@(posedge clk) disable iff (!rst_n)
      rate != '0 |-> period != '0)
    else $error("rate %0d without a period", rate);

  a_err_glitch_pulse: assert property (@(posedge clk) disable iff (!rst_n)
      err_glitch |=> !err_glitch)
    else $error("err_glitch longer than one clock");

  a_err_window_pulse: assert property (@(posedge clk) disable iff (!rst_n)
      err_window |=> !err_window)
    else $error("err_window longer than one clock");

  a_err_range_pulse: assert property (@(posedge clk) disable iff (!rst_n)
      err_range |=> !err_range)
    else $error("err_range longer than one clock");

  a_err_missing_pulse: assert property (@(posedge clk) disable iff (!rst_n)
      err_missing |=> !err_missing)
    else $error("err_missing longer than one clock");

  a_err_enabled: assert property (@(posedge clk) disable iff (!rst_n)
      err_glitch || err_window || err_range || err_missing
          |-> $past(rst_n) && $past(enable) && $past(lock_state) != OFF)
    else $error("an error pulse while not enabled");

  a_err_missing_locked: assert property (@(posedge clk) disable iff (!rst_n)
      err_missing |-> $past(lock_state) == LOCKED)
    else $error("err_missing from state %0d", $past(lock_state));

  // A two-state simulator (Verilator) turns X into 0 or 1, so this fires only in a
  // four-state one.
  a_outputs_known: assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({sample_tick, lock_state, locked, holdover, period, rate, err_glitch,
                   err_window, err_range, err_missing}))
    else $error("unknown value on an output out of reset");
  // verilog_format: on

endmodule

bind wclk_lock wclk_lock_checker #(
    .CLK_FREQ_HZ    (CLK_FREQ_HZ),
    .NOMINAL_RATE_HZ(NOMINAL_RATE_HZ),
    .TOLERANCE      (TOLERANCE),
    .PERIOD_W       (PERIOD_W)
) u_wclk_lock_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .enable         (enable),
    .sample_tick    (sample_tick),
    .lock_state     (lock_state),
    .locked         (locked),
    .holdover       (holdover),
    .period         (period),
    .rate           (rate),
    .err_glitch     (err_glitch),
    .err_window     (err_window),
    .err_range      (err_range),
    .err_missing    (err_missing),
    .tick_period_int(tick_bus.period[PERIOD_W+FRAC_W-1:FRAC_W]),
    .run            (tick_bus.run),
    .accept         (tick_bus.accept),
    .lock_edge      (tick_bus.lock),
    .fire           (tick_bus.fire),
    .avg_int        (meas_bus.avg[PERIOD_W+FRAC_W-1:FRAC_W]),
    .half_period    (meas_bus.half_period)
);
