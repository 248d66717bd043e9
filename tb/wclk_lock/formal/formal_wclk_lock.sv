// Formal harness of wclk_lock: any word clock, enable, format and reset, and
// the guarantees of the specification on the ticks, the state and the status
// outputs proved at the top level.
module formal_wclk_lock #(
    parameter int unsigned CLK_FREQ_HZ     = 50_000_000,
    parameter int unsigned NOMINAL_RATE_HZ = 192_000,
    parameter int unsigned LOCK_COUNT      = 1,
    parameter int unsigned LOSS_COUNT      = 1,
    parameter int unsigned TOLERANCE       = 1,
    parameter int unsigned GLITCH_LEN      = 1,
    parameter int unsigned PERIOD_W        = 16,
    // 0: no constraint on the word clock; 1: the word clock never changes, so
    // the block runs free from its enabling edge.
    parameter bit          NO_WORD_CLOCK   = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic wclk,
    input logic enable,
    input logic cfg_falling_edge
);
  import wclk_lock_pkg::*;

  localparam int unsigned AVG_W = PERIOD_W + FRAC_W;
  localparam longint unsigned NOM_FX = nominal_period_fx(CLK_FREQ_HZ, NOMINAL_RATE_HZ);
  localparam int unsigned NOM_INT = 32'(NOM_FX >> FRAC_W);
  // Clocks counted by the harness: enough for the longest gap the
  // specification allows at any legal average period.
  localparam int unsigned GAP_W = PERIOD_W + 2;
  localparam logic [GAP_W-1:0] GAP_MAX = '1;
  localparam logic [6:0] SPACING_SAT = 7'(MIN_TICK_SPACING);

  logic                    sample_tick;
  logic [LOCK_STATE_W-1:0] lock_state;
  logic                    locked;
  logic                    holdover;
  logic [       AVG_W-1:0] period;
  logic [      RATE_W-1:0] rate;
  logic                    err_glitch;
  logic                    err_window;
  logic                    err_range;
  logic                    err_missing;

  wclk_lock #(
      .CLK_FREQ_HZ    (CLK_FREQ_HZ),
      .NOMINAL_RATE_HZ(NOMINAL_RATE_HZ),
      .LOCK_COUNT     (LOCK_COUNT),
      .LOSS_COUNT     (LOSS_COUNT),
      .TOLERANCE      (TOLERANCE),
      .GLITCH_LEN     (GLITCH_LEN),
      .PERIOD_W       (PERIOD_W)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .wclk            (wclk),
      .enable          (enable),
      .cfg_falling_edge(cfg_falling_edge),
      .sample_tick     (sample_tick),
      .lock_state      (lock_state),
      .locked          (locked),
      .holdover        (holdover),
      .period          (period),
      .rate            (rate),
      .err_glitch      (err_glitch),
      .err_window      (err_window),
      .err_range       (err_range),
      .err_missing     (err_missing)
  );

  // The flywheel period P, the average A and the window bound of the
  // specification, as the internal interfaces carry them.
  logic [PERIOD_W-1:0] p_int;
  logic [PERIOD_W-1:0] a_int;
  logic [  PERIOD_W:0] win_hi;
  logic [PERIOD_W-1:0] half_period;

  assign p_int       = u_dut.tick_bus.period[AVG_W-1:FRAC_W];
  assign a_int       = u_dut.meas_bus.avg[AVG_W-1:FRAC_W];
  assign win_hi      = u_dut.meas_bus.win_hi;
  assign half_period = u_dut.meas_bus.half_period;

  // The proof starts in reset; the harness's own age counter is the one
  // register with an initial value (a formal-only construct), with the flags
  // of the harness's own bookkeeping of the unreset average below. The state is defined from
  // cycle 1 on, and a previous cycle's from cycle 2 on.
  logic [1:0] age_q = 2'd0;
  logic       valid;
  logic       valid_prev;
  logic       settled;

  always_ff @(posedge clk) begin
    if (age_q != 2'd3) begin
      age_q <= age_q + 2'd1;
    end
  end

  assign valid      = (age_q != 2'd0);
  assign valid_prev = (age_q >= 2'd2);
  // From cycle 3 on the unreset window registers have followed the average.
  assign settled    = (age_q == 2'd3);

  // The previous cycle's inputs and outputs.
  logic                    rst_low_q;
  logic                    enable_low_q;
  logic                    tick_q;
  logic [LOCK_STATE_W-1:0] state_q;
  logic                    report_q;
  logic [       AVG_W-1:0] p_q;
  logic                    err_glitch_q;
  logic                    err_window_q;
  logic                    err_range_q;
  logic                    err_missing_q;
  // The last of FREERUN and HOLDOVER seen: the state an ACQUIRE came from.
  logic [LOCK_STATE_W-1:0] origin_q;

  always_ff @(posedge clk) begin
    rst_low_q     <= !rst_n;
    enable_low_q  <= !enable;
    tick_q        <= sample_tick;
    state_q       <= lock_state;
    report_q      <= locked || holdover;
    p_q           <= u_dut.tick_bus.period;
    err_glitch_q  <= err_glitch;
    err_window_q  <= err_window;
    err_range_q   <= err_range;
    err_missing_q <= err_missing;
    if (!rst_n) begin
      origin_q <= WL_FREERUN;
    end else if ((lock_state == WL_FREERUN) || (lock_state == WL_HOLDOVER)) begin
      origin_q <= lock_state;
    end
  end

  // Clocks since the last tick, saturating: reset makes the next tick the
  // first, as since_tick's reset value does.
  logic [6:0] spacing_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spacing_q <= SPACING_SAT;
    end else if (sample_tick) begin
      spacing_q <= 7'd1;
    end else if (spacing_q != SPACING_SAT) begin
      spacing_q <= spacing_q + 7'd1;
    end
  end

  // The enabling edge is the one that leaves OFF; from it the first tick is
  // owed NOM_INT clocks later unless a lock edge comes first.
  logic             enabling;
  logic [GAP_W-1:0] since_enable_q;
  logic             first_owed_q;

  assign enabling = rst_n && enable && (lock_state == WL_OFF);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_enable_q <= '0;
      first_owed_q   <= 1'b0;
    end else if (enabling) begin
      since_enable_q <= '0;
      first_owed_q   <= 1'b1;
    end else begin
      if (since_enable_q != GAP_MAX) begin
        since_enable_q <= since_enable_q + 1'b1;
      end
      if (sample_tick || u_dut.tick_bus.lock) begin
        first_owed_q <= 1'b0;
      end
    end
  end

  // The interval since the last tick (or the enabling edge) and the bound of
  // the specification on it. After a tick that the flywheel made (or the
  // enabling edge): P_int + 1 of the earlier tick. After a tick that follows
  // a reference in LOCKED (an accepted edge or the lock edge): A_int + W, as
  // win_hi carries it, the largest since the cycle before the tick (the
  // edge's update moves A within the interval). Once a lock edge has skipped
  // its tick: (A_int >> 1) as it was before the lock edge's update, plus
  // A_int + W after it. The bound is compared in the next cycle, so the
  // cycle of a tick checks the interval it ends against that interval's bound.
  logic [   GAP_W-1:0] gap_q;
  logic [   GAP_W-1:0] limit_q;
  logic                interval_q;
  logic                ref_tick_q;
  logic                skipped_q;
  logic [PERIOD_W-1:0] p_tick_q;
  logic                lock_q;
  logic                accept_q;
  logic [  PERIOD_W:0] win_hi_q;
  logic [  PERIOD_W:0] win_max_q;
  logic [PERIOD_W-1:0] half_q;
  logic [PERIOD_W-1:0] skip_half_q;
  logic                skip_now;
  logic                skipped;
  logic [  PERIOD_W:0] win_max;
  logic [PERIOD_W-1:0] skip_half;
  logic [   GAP_W-1:0] limit;

  // A lock edge in the cycle before whose tick was not made.
  assign skip_now  = lock_q && !sample_tick;
  assign skipped   = skipped_q || skip_now;
  assign skip_half = skip_now ? half_q : skip_half_q;
  assign win_max   = (win_hi > win_max_q) ? win_hi : win_max_q;

  always_comb begin
    if (skipped) begin
      limit = GAP_W'(skip_half) + GAP_W'(win_max);
    end else if (ref_tick_q) begin
      limit = GAP_W'(win_max);
    end else begin
      limit = GAP_W'(p_tick_q) + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    lock_q   <= rst_n && enable && u_dut.tick_bus.lock;
    accept_q <= rst_n && enable && u_dut.tick_bus.accept;
    win_hi_q <= win_hi;
    half_q   <= half_period;
    limit_q  <= limit;
    if (sample_tick || skip_now) begin
      win_max_q <= (win_hi > win_hi_q) ? win_hi : win_hi_q;
    end else begin
      win_max_q <= win_max;
    end
    if (!rst_n || !enable) begin
      interval_q <= 1'b0;
    end else if (enabling) begin
      interval_q <= 1'b1;
      gap_q      <= '0;
      ref_tick_q <= 1'b0;
      skipped_q  <= 1'b0;
      p_tick_q   <= PERIOD_W'(NOM_INT);
    end else if (sample_tick) begin
      gap_q      <= GAP_W'(1);
      ref_tick_q <= lock_q || accept_q;
      skipped_q  <= 1'b0;
      p_tick_q   <= p_int;
    end else begin
      if (gap_q != GAP_MAX) begin
        gap_q <= gap_q + 1'b1;
      end
      skipped_q <= skipped;
      if (skip_now) begin
        skip_half_q <= half_q;
      end
    end
  end

  // The average has been seeded at least once: from then on it holds a
  // period in range, since it is seeded and updated only with periods in
  // range (and never reset). Its bounds by the specification, for S.
  localparam int unsigned ACC_W = AVG_W + AVG_SHIFT;
  localparam logic [ACC_W-1:0] ACC_MIN = ACC_W'(MIN_PERIOD) << (FRAC_W + AVG_SHIFT);
  localparam logic [ACC_W-1:0] ACC_MAX =
      ((ACC_W'(2 ** PERIOD_W - 1)) << (FRAC_W + AVG_SHIFT)) + ACC_W'(2 ** AVG_SHIFT - 1);
  logic seeded_ever_q = 1'b0;

  always_ff @(posedge clk) begin
    if (valid && u_dut.meas_bus.seed) begin
      seeded_ever_q <= 1'b1;
    end
  end

  // An interval that follows the flywheel: begun with a tick the flywheel
  // made (or at the enabling edge), with no re-phase in it.
  logic             flywheel_interval;
  logic             ref_interval;
  logic             tracking;
  logic [GAP_W-1:0] fly_sum;

  assign flywheel_interval = interval_q && !ref_tick_q && !skipped;
  assign ref_interval = interval_q && ref_tick_q && !skipped;
  assign tracking = (lock_state == WL_LOCKED) && u_dut.tick_bus.undisturbed;
  assign fly_sum = gap_q + GAP_W'(u_dut.u_tick_gen.fw_count);

  // The previous cycle's average and window half-width, the strobes that
  // change the average, and the flywheel period.
  logic [   AVG_W-1:0] avg_q;
  logic [PERIOD_W-1:0] half_width_q;
  logic                avg_load_q;
  logic [   AVG_W-1:0] period_q;
  logic                start_q;

  always_ff @(posedge clk) begin
    avg_q        <= u_dut.meas_bus.avg;
    half_width_q <= u_dut.u_period_meas.half_width;
    avg_load_q   <= u_dut.meas_bus.seed || u_dut.meas_bus.update;
    period_q     <= u_dut.tick_bus.period;
    start_q      <= rst_n && u_dut.tick_bus.start;
  end

  // The average before its last seed or update, and whether that was an
  // update: an update moves A_int by at most W / 2^K + 2 clocks, since it
  // takes a period in the window.
  logic [   AVG_W-1:0] avg_before_q;
  logic                by_update_q = 1'b0;
  logic                update_q;
  logic [   AVG_W-1:0] avg_before;
  logic                by_update;
  logic [PERIOD_W-1:0] a_before_int;
  logic [PERIOD_W-1:0] a_low;
  logic [PERIOD_W-1:0] w_before;

  always_ff @(posedge clk) begin
    update_q <= u_dut.meas_bus.update;
    if (avg_load_q && valid_prev) begin
      avg_before_q <= avg_q;
      by_update_q  <= update_q;
    end
  end

  assign avg_before = (avg_load_q && valid_prev) ? avg_q : avg_before_q;
  assign by_update = (avg_load_q && valid_prev) ? update_q : by_update_q;
  assign a_before_int = avg_before[AVG_W-1:FRAC_W];
  assign a_low = (a_before_int < a_int) ? a_before_int : a_int;
  assign w_before = PERIOD_W'(WINDOW_MARGIN) + PERIOD_W'((32'(a_before_int) * TOLERANCE) >> TOL_SHIFT);

  // The largest window bound and half period of any average.
  localparam logic [PERIOD_W:0] WIN_HI_MAX = (PERIOD_W + 1)'(2 ** PERIOD_W - 1)
      + (PERIOD_W + 1)'(WINDOW_MARGIN) + (PERIOD_W + 1)'(((2 ** PERIOD_W - 1) * TOLERANCE) >> TOL_SHIFT);
  localparam logic [PERIOD_W-1:0] W_MAX = PERIOD_W'(WINDOW_MARGIN)
      + PERIOD_W'(((2 ** PERIOD_W - 1) * TOLERANCE) >> TOL_SHIFT);
  localparam logic [PERIOD_W-1:0] HALF_MAX = PERIOD_W'((2 ** PERIOD_W - 1) >> 1);

  // Loads of the average two and three cycles back.
  logic avg_load_qq;
  logic avg_load_qqq;

  always_ff @(posedge clk) begin
    avg_load_qq  <= avg_load_q;
    avg_load_qqq <= avg_load_qq;
  end

  // W of the current and of the previous cycle's average, by the formula.
  logic [PERIOD_W-1:0] w_of_a;
  assign w_of_a = PERIOD_W'(WINDOW_MARGIN) + PERIOD_W'((32'(a_int) * TOLERANCE) >> TOL_SHIFT);

  logic [PERIOD_W-1:0] a_int_q;
  logic [PERIOD_W-1:0] w_of_a_q;

  assign a_int_q  = avg_q[AVG_W-1:FRAC_W];
  assign w_of_a_q = PERIOD_W'(WINDOW_MARGIN) + PERIOD_W'((32'(a_int_q) * TOLERANCE) >> TOL_SHIFT);

  // The average was seeded two cycles back: the window bounds follow it.
  logic seeded_prev_q = 1'b0;
  logic seeded_prev2_q = 1'b0;

  always_ff @(posedge clk) begin
    seeded_prev_q  <= seeded_ever_q;
    seeded_prev2_q <= seeded_prev_q;
  end

  logic any_err;
  assign any_err = err_glitch || err_window || err_range || err_missing;

  generate
    if (NO_WORD_CLOCK) begin : gen_no_word_clock
      m_wclk_still :
      assume property (@(posedge clk) !valid || (wclk == 1'b0));
      // Without a word clock the filtered level stays 0, no edge is seen and
      // the block stays in FREERUN while enabled.
      h_no_edges :
      assert property (@(posedge clk)
          !valid_prev || (!u_dut.u_input_cond.wclk_sync && !u_dut.edge_bus.level
          && !u_dut.edge_bus.rise && !u_dut.edge_bus.fall));
      h_freerun_only :
      assert property (@(posedge clk)
          !valid || (lock_state == WL_OFF) || (lock_state == WL_FREERUN));
    end
  endgenerate

  // verilog_format: off
  // Reset is applied in the first cycle; afterwards it may come at any time.
  m_reset_first: assume property (@(posedge clk) valid || !rst_n);

  // Ticks only while enabled and out of reset: never while OFF, in the cycle
  // after reset or after an edge that samples enable low.
  p_tick_not_off: assert property (@(posedge clk)
      !valid || !sample_tick || (lock_state != WL_OFF));
  p_tick_not_after_reset: assert property (@(posedge clk)
      !valid || !sample_tick || !rst_low_q);
  p_tick_not_after_disable: assert property (@(posedge clk)
      !valid || !sample_tick || !enable_low_q);

  // sample_tick is one clock wide, and ticks are at least the family's
  // minimum tick spacing apart.
  p_tick_one_clock: assert property (@(posedge clk)
      !valid_prev || !(tick_q && sample_tick));
  p_tick_spacing: assert property (@(posedge clk)
      !valid || !sample_tick || (spacing_q >= SPACING_SAT));

  // The first tick after enabling comes NOM_INT clocks after the enabling
  // edge, unless a lock edge comes earlier.
  p_first_tick_not_early: assert property (@(posedge clk)
      !valid || !first_owed_q || !sample_tick || (since_enable_q == GAP_W'(NOM_INT)));
  p_first_tick_on_time: assert property (@(posedge clk)
      !valid || !first_owed_q || (lock_state == WL_OFF)
      || (since_enable_q != GAP_W'(NOM_INT)) || sample_tick);

  // While enabled the ticks never stop: the gap between ticks stays within
  // the bound of the interval.
  p_tick_gap: assert property (@(posedge clk)
      !valid || !interval_q || (lock_state == WL_OFF) || (gap_q <= limit_q));

  // lock_state takes only the values of lock_state_e.
  p_state_legal: assert property (@(posedge clk)
      !valid || (lock_state <= WL_HOLDOVER));

  // Reset and an edge that samples enable low lead to OFF; the edge that
  // samples enable high in OFF leads to FREERUN.
  p_reset_to_off: assert property (@(posedge clk)
      !valid || !rst_low_q || (lock_state == WL_OFF));
  p_disable_to_off: assert property (@(posedge clk)
      !valid || !enable_low_q || (lock_state == WL_OFF));
  p_enable_to_freerun: assert property (@(posedge clk)
      !valid_prev || rst_low_q || enable_low_q || (state_q != WL_OFF)
      || (lock_state == WL_FREERUN));

  // The transitions of the state table while enabled.
  p_freerun_next: assert property (@(posedge clk)
      !valid_prev || rst_low_q || enable_low_q || (state_q != WL_FREERUN)
      || (lock_state == WL_FREERUN) || (lock_state == WL_ACQUIRE));
  p_acquire_next: assert property (@(posedge clk)
      !valid_prev || rst_low_q || enable_low_q || (state_q != WL_ACQUIRE)
      || (lock_state == WL_ACQUIRE) || (lock_state == WL_LOCKED) || (lock_state == origin_q));
  p_locked_next: assert property (@(posedge clk)
      !valid_prev || rst_low_q || enable_low_q || (state_q != WL_LOCKED)
      || (lock_state == WL_LOCKED) || (lock_state == WL_HOLDOVER));
  p_holdover_next: assert property (@(posedge clk)
      !valid_prev || rst_low_q || enable_low_q || (state_q != WL_HOLDOVER)
      || (lock_state == WL_HOLDOVER) || (lock_state == WL_ACQUIRE));
  // ACQUIRE is entered only from FREERUN and HOLDOVER, so origin_q is its origin.
  p_acquire_entry: assert property (@(posedge clk)
      !valid_prev || (lock_state != WL_ACQUIRE) || (state_q == WL_ACQUIRE)
      || (state_q == WL_FREERUN) || (state_q == WL_HOLDOVER));

  // locked and holdover agree with lock_state; holdover in ACQUIRE only
  // when it came from HOLDOVER.
  p_locked_level: assert property (@(posedge clk)
      !valid || (locked == (lock_state == WL_LOCKED)));
  p_holdover_level: assert property (@(posedge clk)
      !valid || (holdover == ((lock_state == WL_HOLDOVER)
      || ((lock_state == WL_ACQUIRE) && (origin_q == WL_HOLDOVER)))));

  // period and rate: P and its class of the cycle before when locked or
  // holdover was set then, else 0 and RATE_NONE; 0 after reset.
  p_status_cleared: assert property (@(posedge clk)
      !valid_prev || (report_q && !rst_low_q) || ((period == '0) && (rate == RATE_NONE)));
  p_period_follows: assert property (@(posedge clk)
      !valid_prev || !report_q || rst_low_q || (period == p_q));

  // Error pulses are one clock wide.
  p_err_glitch_pulse: assert property (@(posedge clk)
      !valid_prev || !(err_glitch_q && err_glitch));
  p_err_window_pulse: assert property (@(posedge clk)
      !valid_prev || !(err_window_q && err_window));
  p_err_range_pulse: assert property (@(posedge clk)
      !valid_prev || !(err_range_q && err_range));
  p_err_missing_pulse: assert property (@(posedge clk)
      !valid_prev || !(err_missing_q && err_missing));

  // Error pulses only while enabled: never while OFF, after reset or after an
  // edge that samples enable low.
  p_err_not_off: assert property (@(posedge clk)
      !valid || !any_err || ((lock_state != WL_OFF) && !rst_low_q && !enable_low_q));
  // err_window and err_range come from ACQUIRE and LOCKED, err_missing only
  // from LOCKED.
  p_err_window_from: assert property (@(posedge clk)
      !valid_prev || !err_window || (state_q == WL_ACQUIRE) || (state_q == WL_LOCKED));
  p_err_range_from: assert property (@(posedge clk)
      !valid_prev || !err_range || (state_q == WL_ACQUIRE) || (state_q == WL_LOCKED));
  p_err_missing_from: assert property (@(posedge clk)
      !valid_prev || !err_missing || (state_q == WL_LOCKED));

  // Invariants that make the properties above inductive; each is itself a
  // rule of the specification. An ACQUIRE knows the state it came from.
  h_origin_legal: assert property (@(posedge clk)
      !valid || (origin_q == WL_FREERUN) || (origin_q == WL_HOLDOVER));
  h_acquire_origin: assert property (@(posedge clk)
      !valid || (lock_state != WL_ACQUIRE)
      || (u_dut.u_lock_fsm.from_holdover == (origin_q == WL_HOLDOVER)));

  // The average is in range once seeded, and it is in use (LOCKED,
  // HOLDOVER, a seeded ACQUIRE or one from HOLDOVER) only once seeded.
  h_average_range: assert property (@(posedge clk)
      !seeded_ever_q || ((u_dut.u_period_meas.avg_acc >= ACC_MIN)
      && (u_dut.u_period_meas.avg_acc <= ACC_MAX)));
  h_average_in_use: assert property (@(posedge clk)
      !valid || seeded_ever_q || !((lock_state == WL_LOCKED) || (lock_state == WL_HOLDOVER)
      || ((lock_state == WL_ACQUIRE)
      && (u_dut.u_lock_fsm.seeded || u_dut.u_lock_fsm.from_holdover))));
  // The flywheel period while enabled is NOM_FX or an average: in range.
  h_period_range: assert property (@(posedge clk)
      !valid || (lock_state == WL_OFF) || (p_int >= PERIOD_W'(MIN_PERIOD)));

  // Cycle 1 follows the reset of cycle 0; a load of the average restarts
  // count, which shows 1 in the next cycle (0 after reset).
  h_age_reset: assert property (@(posedge clk)
      (age_q > 2'd1) || (!by_update_q && !seeded_ever_q && !seeded_prev_q && !seeded_prev2_q
      && ((age_q == 2'd0) || (rst_low_q && (lock_state == WL_OFF) && !sample_tick
      && (u_dut.meas_bus.count == '0)
      && (spacing_q == SPACING_SAT) && (u_dut.u_tick_gen.since_tick == '1)))));
  h_spacing_range: assert property (@(posedge clk)
      !valid || ((spacing_q >= 7'd1) && (spacing_q <= SPACING_SAT)));
  h_load_count: assert property (@(posedge clk)
      !valid_prev || !avg_load_q || rst_low_q || (u_dut.meas_bus.count == (PERIOD_W + 1)'(1)));

  // The window registers follow the average by the formulas: W and
  // A_int >> 1 one clock after A, the bounds one clock after W. The average
  // changes only at a seed or an update, each with a reference.
  h_half_width: assert property (@(posedge clk)
      !valid || (u_dut.u_period_meas.half_width == w_of_a_q));
  h_half_period: assert property (@(posedge clk)
      !valid || (half_period == (a_int_q >> 1)));
  h_win_hi: assert property (@(posedge clk)
      !valid_prev || (win_hi == ({1'b0, a_int_q} + {1'b0, half_width_q})));
  h_two_w: assert property (@(posedge clk)
      !valid_prev || (u_dut.meas_bus.two_w == {half_width_q, 1'b0}));
  h_half_width_range: assert property (@(posedge clk)
      !valid || ((u_dut.u_period_meas.half_width <= W_MAX)
      && (!valid_prev || (half_width_q <= W_MAX))));
  h_load_history: assert property (@(posedge clk)
      !settled || ((!avg_load_qq || (u_dut.meas_bus.count <= (PERIOD_W + 1)'(2)))
      && (!avg_load_qqq || (u_dut.meas_bus.count <= (PERIOD_W + 1)'(3)))));
  // With no load of the average in the last three cycles the window
  // registers hold the bounds of the current average.
  h_window_settled: assert property (@(posedge clk)
      !settled || avg_load_q || avg_load_qq || avg_load_qqq
      || ((win_hi == {1'b0, a_int} + {1'b0, w_of_a}) && (win_hi_q == win_hi)
      && (u_dut.meas_bus.two_w == {w_of_a, 1'b0})));
  h_window_range: assert property (@(posedge clk)
      !valid_prev || ((win_hi <= WIN_HI_MAX) && (half_period <= HALF_MAX)
      && (!settled || ((win_hi_q <= WIN_HI_MAX) && (half_q <= HALF_MAX)))));
  h_interval_range: assert property (@(posedge clk)
      !valid || !interval_q || !(ref_tick_q || skipped_q)
      || ((win_max_q <= WIN_HI_MAX) && (!skipped_q || (skip_half_q <= HALF_MAX))));
  h_win_lo: assert property (@(posedge clk)
      !valid_prev || (u_dut.u_period_meas.win_lo == a_int_q - half_width_q));
  h_update_step: assert property (@(posedge clk)
      !valid_prev || !by_update || ((32'(a_int) + 32'(w_before >> AVG_SHIFT) + 2 >= 32'(a_before_int))
      && (32'(a_int) <= 32'(a_before_int) + 32'(w_before >> AVG_SHIFT) + 2)));
  h_locked_by_update: assert property (@(posedge clk)
      !valid || (lock_state != WL_LOCKED) || by_update);
  h_avg_changes: assert property (@(posedge clk)
      !valid || avg_load_q || (u_dut.meas_bus.avg == avg_q));
  h_load_restarts: assert property (@(posedge clk)
      !valid || !(u_dut.meas_bus.seed || u_dut.meas_bus.update) || u_dut.meas_bus.restart);

  // The flywheel period: NOM_FX from the start, A of the cycle before in
  // LOCKED and at the lock edge, constant otherwise; NOM_FX in FREERUN and
  // in an ACQUIRE that came from it.
  h_period_start: assert property (@(posedge clk)
      !valid_prev || !start_q || (u_dut.tick_bus.period == AVG_W'(NOM_FX)));
  h_period_follows: assert property (@(posedge clk)
      !valid_prev || start_q || enable_low_q || rst_low_q
      || !((state_q == WL_LOCKED) || lock_q) || (u_dut.tick_bus.period == avg_q));
  h_period_holds: assert property (@(posedge clk)
      !valid_prev || start_q || enable_low_q || rst_low_q || (state_q == WL_LOCKED) || lock_q
      || (u_dut.tick_bus.period == period_q));
  h_freerun_period: assert property (@(posedge clk)
      !valid || !((lock_state == WL_FREERUN)
      || ((lock_state == WL_ACQUIRE) && !u_dut.u_lock_fsm.from_holdover))
      || (u_dut.tick_bus.period == AVG_W'(NOM_FX)));

  // undisturbed only in LOCKED; while it holds the flywheel tracks the
  // window close: fw_count is the previous cycle's win_hi less count.
  h_undisturbed_locked: assert property (@(posedge clk)
      !valid || !u_dut.tick_bus.undisturbed || (lock_state == WL_LOCKED));
  h_track: assert property (@(posedge clk)
      !valid || !tracking || ((u_dut.meas_bus.count <= win_hi_q)
      && (u_dut.u_tick_gen.fw_count == win_hi_q - u_dut.meas_bus.count)));
  // An undisturbed period follows a reference or a skipped lock edge: the
  // clocks since the tick are the clocks since the reference, or at most
  // A_int >> 1 more.
  h_stopped_off: assert property (@(posedge clk)
      !valid || !(rst_low_q || enable_low_q) || (lock_state == WL_OFF));
  h_strobes_run: assert property (@(posedge clk)
      !valid || !(lock_q || accept_q || start_q) || !(rst_low_q || enable_low_q));
  // An accepted edge ticks in the next cycle; an update of the average in
  // LOCKED comes only with an accepted edge or the lock edge.
  h_accept_ticks: assert property (@(posedge clk)
      !valid || !accept_q || sample_tick);
  h_locked_update: assert property (@(posedge clk)
      !valid_prev || !update_q || (state_q != WL_LOCKED) || accept_q || rst_low_q);
  // Once the average has been seeded for two cycles the window bound is at
  // least MIN_PERIOD + 2; LOCKED and HOLDOVER come long after the seed.
  h_seeded_window: assert property (@(posedge clk)
      !valid_prev || !seeded_prev2_q || (seeded_prev_q && (win_hi > (PERIOD_W + 1)'(MIN_PERIOD + 1))
      && (win_hi_q > (PERIOD_W + 1)'(MIN_PERIOD + 1))));
  h_seeded_long: assert property (@(posedge clk)
      !valid || seeded_prev2_q || !((lock_state == WL_LOCKED) || (lock_state == WL_HOLDOVER)
      || ((lock_state == WL_ACQUIRE) && (u_dut.u_lock_fsm.from_holdover
      || (u_dut.u_lock_fsm.seeded && (u_dut.meas_bus.count > (PERIOD_W + 1)'(2)))))));
  // The flywheel starts at the enabling edge, from OFF into FREERUN.
  h_start_from_off: assert property (@(posedge clk)
      !valid_prev || !start_q || ((state_q == WL_OFF) && (lock_state == WL_FREERUN)));
  // LOCKED is entered only from ACQUIRE, at a lock edge.
  h_locked_entry: assert property (@(posedge clk)
      !valid_prev || (lock_state != WL_LOCKED) || (state_q == WL_LOCKED) || lock_q);
  h_lock_edge_locked: assert property (@(posedge clk)
      !valid || !lock_q || ((lock_state == WL_LOCKED) && u_dut.tick_bus.undisturbed
      && (u_dut.meas_bus.count == (PERIOD_W + 1)'(1))));
  h_locked_interval: assert property (@(posedge clk)
      !valid || !tracking || ref_tick_q || skipped || lock_q || accept_q);
  h_track_ref: assert property (@(posedge clk)
      !valid || !tracking || !ref_interval || sample_tick
      || (gap_q == GAP_W'(u_dut.meas_bus.count) - 1'b1));
  h_track_skipped: assert property (@(posedge clk)
      !valid || !tracking || !skipped || !interval_q || sample_tick
      || ((gap_q + 1'b1 <= GAP_W'(skip_half) + GAP_W'(u_dut.meas_bus.count))
      && (gap_q >= GAP_W'(u_dut.meas_bus.count))));

  // Within an interval of the flywheel the clocks since the tick and
  // fw_count add up to P_int - 1 or P_int (exactly NOM_INT - 1 before the
  // first tick), P constant; after a reference they add up to less than the
  // window bound and at least MIN_PERIOD; after a skipped lock edge to less
  // than the bound of the skipped tick.
  h_flywheel_period: assert property (@(posedge clk)
      !valid || !flywheel_interval || (sample_tick && (lock_q || accept_q)) || (p_int == p_tick_q));
  h_flywheel_sum: assert property (@(posedge clk)
      !valid || !flywheel_interval || sample_tick
      || ((fly_sum == GAP_W'(p_tick_q) - 1'b1) || (fly_sum == GAP_W'(p_tick_q))));
  h_flywheel_step: assert property (@(posedge clk)
      !valid || !flywheel_interval || !sample_tick || lock_q || accept_q
      || ((GAP_W'(u_dut.u_tick_gen.fw_count) == GAP_W'(p_int) - 1'b1)
      || (GAP_W'(u_dut.u_tick_gen.fw_count) == GAP_W'(p_int))));
  h_ref_sum: assert property (@(posedge clk)
      !valid || !ref_interval || sample_tick
      || ((fly_sum + 1'b1 <= GAP_W'(win_max)) && (fly_sum > GAP_W'(MIN_PERIOD))));
  h_skipped_sum: assert property (@(posedge clk)
      !valid || !interval_q || !skipped || sample_tick
      || ((fly_sum + 1'b1 <= GAP_W'(skip_half) + GAP_W'(win_max))
      && (fly_sum > GAP_W'(MIN_PERIOD))));
  // In LOCKED the flywheel's close is at least A_int + 2 (of the average
  // before or after the period's update) after the tick, so a window open at
  // 2 W before it is at least 63 clocks after the tick.
  h_close_low: assert property (@(posedge clk)
      !valid || (lock_state != WL_LOCKED) || flywheel_interval || sample_tick
      || (fly_sum + 1'b1 >= GAP_W'(a_low) + GAP_W'(WINDOW_MARGIN)));
  h_close_window: assert property (@(posedge clk)
      !valid || (lock_state != WL_LOCKED) || sample_tick
      || (fly_sum >= GAP_W'(u_dut.meas_bus.two_w) + GAP_W'(MIN_TICK_SPACING - 1)));
  h_open_since: assert property (@(posedge clk)
      !valid || (lock_state != WL_LOCKED) || !u_dut.tick_bus.window_open || sample_tick
      || (u_dut.u_tick_gen.since_tick >= PERIOD_W'(MIN_TICK_SPACING - 1)));
  h_first_sum: assert property (@(posedge clk)
      !valid || !first_owed_q || (lock_state == WL_OFF)
      || ((since_enable_q == gap_q) && flywheel_interval && ((lock_state == WL_FREERUN)
      || ((lock_state == WL_ACQUIRE) && !u_dut.u_lock_fsm.from_holdover))
      && (sample_tick || (fly_sum == GAP_W'(NOM_INT - 1)))));
  // FREERUN is entered only at the enabling edge and from an ACQUIRE that
  // came from FREERUN, so its intervals and theirs follow the flywheel.
  h_freerun_interval: assert property (@(posedge clk)
      !valid || !((lock_state == WL_FREERUN)
      || ((lock_state == WL_ACQUIRE) && !u_dut.u_lock_fsm.from_holdover)) || flywheel_interval);

  // since_tick counts the clocks since the last tick (saturating); the
  // harness's interval is no longer, and its spacing count is since_tick up
  // to its limit. Ticks come only within an interval.
  h_since_gap: assert property (@(posedge clk)
      !valid || !interval_q || sample_tick
      || (gap_q <= GAP_W'(u_dut.u_tick_gen.since_tick)) || (u_dut.u_tick_gen.since_tick == '1));
  h_spacing_since: assert property (@(posedge clk)
      !valid || sample_tick || (spacing_q == ((u_dut.u_tick_gen.since_tick >= PERIOD_W'(SPACING_SAT))
      ? SPACING_SAT : 7'(u_dut.u_tick_gen.since_tick))));
  // The cycle of a tick decides no tick: no fire and no accepted edge (a
  // lock edge there skips its tick, since_tick being 0).
  h_tick_quiet: assert property (@(posedge clk)
      !valid || !sample_tick || !(u_dut.tick_bus.fire || u_dut.tick_bus.accept));
  h_tick_in_interval: assert property (@(posedge clk)
      !valid || !sample_tick || interval_q);
  h_interval_enabled: assert property (@(posedge clk)
      !valid || (lock_state == WL_OFF) || interval_q);

  // rise and fall are the filtered level's transitions: the level is the
  // new one in the cycle of the pulse.
  h_rise_level: assert property (@(posedge clk)
      !valid || !u_dut.edge_bus.rise || u_dut.edge_bus.level);
  h_fall_level: assert property (@(posedge clk)
      !valid || !u_dut.edge_bus.fall || !u_dut.edge_bus.level);

  // A glitch ends a run: the filter's run count is 0 in the cycle of its pulse.
  h_glitch_ends_run: assert property (@(posedge clk)
      !valid || !u_dut.edge_bus.glitch || (u_dut.u_input_cond.run_count == '0));

  // verilog_format: on

endmodule
