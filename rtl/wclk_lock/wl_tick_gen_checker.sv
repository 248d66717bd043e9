// Assertions on wl_tick_gen: the tick rule, the flywheel's start, step,
// countdown and re-phasing, the period it follows, since_tick, and one tick
// per fire outside LOCKED. Bound to wl_tick_gen.
module wl_tick_gen_checker #(
    parameter  int unsigned CLK_FREQ_HZ     = 300_000_000,
    parameter  int unsigned NOMINAL_RATE_HZ = 48_000,
    parameter  int unsigned PERIOD_W        = 16,
    localparam int unsigned FRAC_W          = 8,
    localparam int unsigned AVG_W           = PERIOD_W + FRAC_W
) (
    input logic                clk,
    input logic                rst_n,
    input logic                start,
    input logic                run,
    input logic                in_locked,
    input logic                undisturbed,
    input logic                accept,
    input logic                lock,
    input logic                fire,
    input logic                window_open,
    input logic [   AVG_W-1:0] period,
    input logic [  PERIOD_W:0] count,
    input logic [   AVG_W-1:0] avg,
    input logic [  PERIOD_W:0] win_hi,
    input logic [  PERIOD_W:0] two_w,
    input logic [PERIOD_W-1:0] half_period,
    input logic                sample_tick,
    input logic [  PERIOD_W:0] fw_count,
    input logic [  FRAC_W-1:0] fw_frac,
    input logic [PERIOD_W-1:0] since_tick
);

  // The nominal period with FRAC_W fraction bits, rounded to nearest.
  localparam longint unsigned NOM_FX =
      (64'(CLK_FREQ_HZ) * (64'd1 << FRAC_W) + 64'(NOMINAL_RATE_HZ / 2)) / 64'(NOMINAL_RATE_HZ);
  localparam longint unsigned NOM_INT = NOM_FX >> FRAC_W;

  logic                       exp_tick;
  logic                       stepping;
  logic            [FRAC_W:0] frac_sum;
  longint unsigned            step_count;
  // Cycles since the last re-phase while running (1 in the cycle after it), saturating; 0
  // before the first and after a stop.
  logic            [     2:0] rephase_age;
  // The first three cycles after a re-phase, while the window bound may still follow the
  // previous average; and whether the flywheel has fired since the re-phase.
  logic                       settling;
  logic                       closed;
  // A fire outside LOCKED has happened and the flywheel has run on its own since, and
  // the ticks seen since that fire.
  logic                       fire_chain;
  logic            [     1:0] ticks_since_fire;
  logic                       free_fire;

  assign exp_tick = run && (accept || (fire && !lock) || (lock && (fire || since_tick >= half_period)));
  assign stepping = run && fire && !accept && !lock && !start;
  assign frac_sum = {1'b0, fw_frac} + {1'b0, period[FRAC_W-1:0]};
  assign step_count = 64'(period[AVG_W-1:FRAC_W]) + 64'(frac_sum[FRAC_W]) - 1;
  assign free_fire = run && fire && !in_locked && !lock;
  assign settling = (rephase_age != '0) && (rephase_age < 3'd4);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rephase_age <= '0;
      closed <= 1'b0;
      fire_chain <= 1'b0;
      ticks_since_fire <= '0;
    end else begin
      if (!run || start) begin
        rephase_age <= '0;
      end else if (accept || lock) begin
        rephase_age <= 3'd1;
      end else if (rephase_age != '0 && rephase_age != '1) begin
        rephase_age <= rephase_age + 1'b1;
      end
      if (run && (accept || lock)) begin
        closed <= 1'b0;
      end else if (run && fire) begin
        closed <= 1'b1;
      end
      if (!run || start || in_locked || lock) begin
        fire_chain <= 1'b0;
      end else if (free_fire) begin
        fire_chain <= 1'b1;
      end
      if (free_fire) begin
        ticks_since_fire <= '0;
      end else if (sample_tick && ticks_since_fire != '1) begin
        ticks_since_fire <= ticks_since_fire + 1'b1;
      end
    end
  end

  // verilog_format: off
  a_fire: assert property (@(posedge clk) disable iff (!rst_n)
      fire == (fw_count == '0) && window_open == (fw_count <= two_w))
    else $error("fire %0b window_open %0b with fw_count %0d, 2 W %0d", fire, window_open,
                fw_count, two_w);

  // A tick in the cycle after an accepted edge, a fire outside the lock edge, or a lock
  // edge that passes the rule, and at no other time.
  a_tick_rule: assert property (@(posedge clk) disable iff (!rst_n)
      1 |=> sample_tick == $past(exp_tick))
    else $error("sample_tick %0b; accept %0b fire %0b lock %0b since_tick %0d half %0d run %0b",
                sample_tick, $past(accept), $past(fire), $past(lock), $past(since_tick),
                $past(half_period), $past(run));

  a_start: assert property (@(posedge clk) disable iff (!rst_n)
      start |=> 64'(fw_count) == NOM_INT - 1 && fw_frac == '0 && 64'(period) == NOM_FX)
    else $error("after start fw_count %0d fw_frac %0d P %0d, expected %0d 0 %0d", fw_count,
                fw_frac, period, NOM_INT - 1, NOM_FX);

  a_step: assert property (@(posedge clk) disable iff (!rst_n)
      stepping |=> fw_frac == $past(frac_sum[FRAC_W-1:0]) && 64'(fw_count) == $past(step_count))
    else $error("step to fw_count %0d fw_frac %0d, the formula gives %0d %0d", fw_count,
                fw_frac, $past(step_count), $past(frac_sum[FRAC_W-1:0]));

  a_rephase_frac: assert property (@(posedge clk) disable iff (!rst_n)
      run && (accept || lock) |=> fw_frac == '0)
    else $error("fw_frac %0d after a re-phase", fw_frac);

  a_countdown: assert property (@(posedge clk) disable iff (!rst_n)
      run && !start && !fire && !accept && !lock && !((in_locked && undisturbed) || settling)
          |=> fw_count == $past(fw_count) - 1'b1 && fw_frac == $past(fw_frac))
    else $error("fw_count %0d after %0d without a fire or re-phase", fw_count, $past(fw_count));

  // Through the third cycle after a re-phase the countdown tracks the window bound whatever
  // the state, after a bad event and after a loss of the lock alike, so that it ends at the
  // settled close.
  a_settle_track: assert property (@(posedge clk) disable iff (!rst_n)
      run && !start && !fire && !accept && !lock && settling
          |=> fw_count == $past(win_hi - count) - 1'b1 && fw_frac == $past(fw_frac))
    else $error("fw_count %0d after a re-phase, win_hi - count - 1 was %0d", fw_count,
                $past(win_hi - count) - 1'b1);

  // After a re-phase, from the fourth cycle on, the flywheel fires at the window close, in an
  // undisturbed period and after a bad event alike.
  a_rephased_count: assert property (@(posedge clk) disable iff (!rst_n)
      in_locked && !closed && rephase_age >= 3'd4 |-> fw_count == win_hi - count)
    else $error("fw_count %0d before the close after a re-phase, A_int + W - count = %0d", fw_count,
                win_hi - count);

  a_period_follows_avg: assert property (@(posedge clk) disable iff (!rst_n)
      run && (in_locked || lock) |=> period == $past(avg))
    else $error("P %0d in LOCKED, A one clock before %0d", period, $past(avg));

  a_period_held: assert property (@(posedge clk) disable iff (!rst_n)
      !start && !in_locked && !lock |=> period == $past(period))
    else $error("P changed from %0d to %0d outside LOCKED", $past(period), period);

  a_since_reset: assert property (@(posedge clk) disable iff (!rst_n)
      !$past(rst_n) |-> since_tick == '1 && !sample_tick)
    else $error("since_tick %0d after reset", since_tick);

  a_since_tick: assert property (@(posedge clk) disable iff (!rst_n)
      1 |=> since_tick == (sample_tick ? '0
                           : $past(since_tick) == '1 ? '1 : $past(since_tick) + 1'b1))
    else $error("since_tick %0d after %0d with sample_tick %0b", since_tick, $past(since_tick),
                sample_tick);

  // Outside LOCKED every fire makes one tick: exactly one between two fires.
  a_one_tick_per_fire: assert property (@(posedge clk) disable iff (!rst_n)
      free_fire && fire_chain |-> ticks_since_fire == 2'd1)
    else $error("%0d ticks between two fires", ticks_since_fire);
  // verilog_format: on

endmodule

bind wl_tick_gen wl_tick_gen_checker #(
    .CLK_FREQ_HZ    (CLK_FREQ_HZ),
    .NOMINAL_RATE_HZ(NOMINAL_RATE_HZ),
    .PERIOD_W       (PERIOD_W)
) u_wl_tick_gen_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .start      (tick_bus.start),
    .run        (tick_bus.run),
    .in_locked  (tick_bus.in_locked),
    .undisturbed(tick_bus.undisturbed),
    .accept     (tick_bus.accept),
    .lock       (tick_bus.lock),
    .fire       (tick_bus.fire),
    .window_open(tick_bus.window_open),
    .period     (tick_bus.period),
    .count      (meas_bus.count),
    .avg        (meas_bus.avg),
    .win_hi     (meas_bus.win_hi),
    .two_w      (meas_bus.two_w),
    .half_period(meas_bus.half_period),
    .sample_tick(sample_tick),
    .fw_count   (fw_count),
    .fw_frac    (fw_frac),
    .since_tick (since_tick)
);
