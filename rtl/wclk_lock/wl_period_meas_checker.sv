// Assertions on wl_period_meas: the period counter, the range, window and
// timeout results, the seed and update strobes, the average's state and its
// formulas, and the window registers that follow the average. Bound to
// wl_period_meas.
module wl_period_meas_checker #(
    parameter  int unsigned PERIOD_W  = 16,
    parameter  int unsigned TOLERANCE = 8,
    localparam int unsigned FRAC_W    = 8,
    localparam int unsigned AVG_SHIFT = 6,
    localparam int unsigned AVG_W     = PERIOD_W + FRAC_W,
    localparam int unsigned ACC_W     = PERIOD_W + FRAC_W + AVG_SHIFT
) (
    input logic                clk,
    input logic                rst_n,
    input logic                restart,
    input logic                seed,
    input logic                update,
    input logic [  PERIOD_W:0] count,
    input logic [   AVG_W-1:0] avg,
    input logic                in_range,
    input logic                in_window,
    input logic                timeout,
    input logic [  PERIOD_W:0] win_hi,
    input logic [  PERIOD_W:0] two_w,
    input logic [PERIOD_W-1:0] half_period,
    input logic [   ACC_W-1:0] avg_acc,
    input logic [PERIOD_W-1:0] half_width,
    input logic [PERIOD_W-1:0] win_lo
);

  localparam longint unsigned MIN_PERIOD = 128;
  localparam longint unsigned MAX_PERIOD = (64'd1 << PERIOD_W) - 1;
  localparam longint unsigned WINDOW_MARGIN = 2;
  localparam int unsigned TOL_SHIFT = 10;

  longint unsigned avg_int;
  longint unsigned expected_w;
  longint unsigned expected_acc;
  // The average has been seeded since reset (only in-range periods seed or update it).
  logic seeded_once;

  assign avg_int = 64'(avg >> FRAC_W);
  assign expected_w = WINDOW_MARGIN + ((avg_int * 64'(TOLERANCE)) >> TOL_SHIFT);
  assign expected_acc = seed ? 64'(count) << (FRAC_W + AVG_SHIFT)
      : update ? 64'(avg_acc) - (64'(avg_acc) >> AVG_SHIFT) + (64'(count) << FRAC_W) : 64'(avg_acc);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seeded_once <= 1'b0;
    end else if (seed) begin
      seeded_once <= 1'b1;
    end
  end

  // verilog_format: off
  a_count_reset: assert property (@(posedge clk) disable iff (!rst_n)
      !$past(rst_n) |-> count == '0)
    else $error("count %0d after reset", count);

  a_count_step: assert property (@(posedge clk) disable iff (!rst_n)
      1 |=> count == ($past(restart) ? (PERIOD_W + 1)'(1)
                      : $past(count) == '1 ? '1 : $past(count) + 1'b1))
    else $error("count %0d after %0d with restart %0b", count, $past(count), $past(restart));

  a_in_range: assert property (@(posedge clk) disable iff (!rst_n)
      in_range == (64'(count) >= MIN_PERIOD && 64'(count) <= MAX_PERIOD))
    else $error("in_range %0b with count %0d", in_range, count);

  a_timeout: assert property (@(posedge clk) disable iff (!rst_n)
      timeout == (64'(count) == MAX_PERIOD + 1))
    else $error("timeout %0b with count %0d", timeout, count);

  a_in_window: assert property (@(posedge clk) disable iff (!rst_n)
      in_window == (count >= (PERIOD_W + 1)'(win_lo) && count <= win_hi))
    else $error("in_window %0b with count %0d, window %0d .. %0d", in_window, count, win_lo,
                win_hi);

  a_seed_update_in_range: assert property (@(posedge clk) disable iff (!rst_n)
      seed || update |-> in_range && !(seed && update))
    else $error("seed %0b update %0b with count %0d", seed, update, count);

  a_acc_formula: assert property (@(posedge clk) disable iff (!rst_n)
      1 |=> 64'(avg_acc) == $past(expected_acc))
    else $error("average state %0d, expected %0d (seed %0b update %0b count %0d)", avg_acc,
                $past(expected_acc), $past(seed), $past(update), $past(count));

  a_avg_of_acc: assert property (@(posedge clk) disable iff (!rst_n)
      avg == AVG_W'(avg_acc >> AVG_SHIFT))
    else $error("avg %0d is not the state %0d >> %0d", avg, avg_acc, AVG_SHIFT);

  a_avg_in_range: assert property (@(posedge clk) disable iff (!rst_n)
      seeded_once |-> avg_int >= MIN_PERIOD && avg_int <= MAX_PERIOD)
    else $error("A_int %0d out of range after a seed", avg_int);

  // W and A_int >> 1 follow A one clock later, the bounds two. W, A_int + W and 2 W fit their
  // registers for any A. A_int - W is not negative for a seeded average (A_int >= MIN_PERIOD);
  // one not seeded since reset holds any value, below W too, where the lower bound has none.
  a_half_width: assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && avg == $past(avg) |-> 64'(half_width) == expected_w
          && 64'(half_period) == avg_int >> 1)
    else $error("W %0d, A_int >> 1 %0d for A_int %0d", half_width, half_period, avg_int);

  a_bounds: assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && $past(rst_n, 2) && avg == $past(avg) && avg == $past(avg, 2)
          |-> (64'(win_lo) == avg_int - expected_w || (!seeded_once && avg_int < expected_w))
          && 64'(win_hi) == avg_int + expected_w && 64'(two_w) == 2 * expected_w)
    else $error("window %0d .. %0d, 2 W %0d for A_int %0d, W %0d", win_lo, win_hi, two_w,
                avg_int, expected_w);
  // verilog_format: on

endmodule

bind wl_period_meas wl_period_meas_checker #(
    .PERIOD_W (PERIOD_W),
    .TOLERANCE(TOLERANCE)
) u_wl_period_meas_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .restart    (meas_bus.restart),
    .seed       (meas_bus.seed),
    .update     (meas_bus.update),
    .count      (meas_bus.count),
    .avg        (meas_bus.avg),
    .in_range   (meas_bus.in_range),
    .in_window  (meas_bus.in_window),
    .timeout    (meas_bus.timeout),
    .win_hi     (meas_bus.win_hi),
    .two_w      (meas_bus.two_w),
    .half_period(meas_bus.half_period),
    .avg_acc    (avg_acc),
    .half_width (half_width),
    .win_lo     (win_lo)
);
