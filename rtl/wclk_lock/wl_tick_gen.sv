// Tick generator: the flywheel (period, countdown and fraction accumulator)
// that makes every tick not following an accepted edge, its re-phasing at
// accepted edges and its tracking of the window close, the lock-edge rule,
// and sample_tick.
module wl_tick_gen
  import wclk_lock_pkg::*;
#(
    parameter int unsigned CLK_FREQ_HZ     = 300_000_000,
    parameter int unsigned NOMINAL_RATE_HZ = 48_000,
    parameter int unsigned PERIOD_W        = 16
) (
    input  logic           clk,
    input  logic           rst_n,
           wl_tick_if.tick tick_bus,
           wl_meas_if.tick meas_bus,
    output logic           sample_tick
);

  localparam int unsigned AVG_W = PERIOD_W + FRAC_W;
  localparam longint unsigned NOM_FX_VALUE = nominal_period_fx(CLK_FREQ_HZ, NOMINAL_RATE_HZ);
  localparam logic [AVG_W-1:0] NOM_FX = AVG_W'(NOM_FX_VALUE);
  // The first fire comes NOM_INT - 1 clocks after the enabling edge.
  localparam logic [PERIOD_W:0] NOM_COUNT_START = (PERIOD_W + 1)'((NOM_FX_VALUE >> FRAC_W) - 1);
  // W follows the average one clock after a re-phase's update and win_hi one
  // clock after W, so win_hi is settled from the third cycle after the
  // reference cycle (count 3) on: tracking through that cycle loads the
  // settled close.
  localparam logic [PERIOD_W:0] SETTLE_COUNT = (PERIOD_W + 1)'(3);

  logic [   AVG_W-1:0] fw_period;
  logic [  PERIOD_W:0] fw_count;
  logic [  FRAC_W-1:0] fw_frac;
  logic [PERIOD_W-1:0] since_tick;

  logic                fire;
  logic [    FRAC_W:0] frac_sum;
  logic [  PERIOD_W:0] step_count;
  logic [  PERIOD_W:0] track_count;
  logic                lock_tick;
  logic                tick_now;
  logic                rephase;
  // The first three cycles after a re-phase (count 1 to 3): win_hi shows
  // the re-phase's update of the average only in the last of them.
  logic                settling;
  logic                track;

  assign fire = (fw_count == '0);
  assign frac_sum = {1'b0, fw_frac} + {1'b0, fw_period[FRAC_W-1:0]};
  assign step_count = {1'b0, fw_period[AVG_W-1:FRAC_W]} + (PERIOD_W + 1)'(frac_sum[FRAC_W]) - 1'b1;
  // In an undisturbed LOCKED period the countdown ends at the window close,
  // A_int + W clocks after the reference.
  assign track_count = meas_bus.win_hi - meas_bus.count - 1'b1;
  // The lock edge gives its own tick only when the flywheel's last one is at
  // least half a period back, so the change of reference never crowds two ticks.
  assign lock_tick = fire || (since_tick >= meas_bus.half_period);
  assign tick_now = tick_bus.lock ? lock_tick : (tick_bus.accept || fire);
  assign rephase = tick_bus.accept || tick_bus.lock;
  // A bad event can come before win_hi has followed the re-phase's update;
  // tracking on through those cycles keeps the close of a disturbed period
  // at the settled A_int + W instead of the previous W. The settling cycles
  // belong to the re-phase, not to the state: a bad event there that loses
  // the lock clears the locked register from the next cycle on, while the
  // load from the settled bound is still due, so that the first fire of
  // HOLDOVER is at the settled close too.
  assign track = (tick_bus.in_locked && tick_bus.undisturbed) || settling;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fw_count    <= '0;
      sample_tick <= 1'b0;
      since_tick  <= '1;
      settling    <= 1'b0;
    end else begin
      sample_tick <= tick_bus.run && tick_now;
      if (tick_bus.run && tick_now) begin
        since_tick <= '0;
      end else if (since_tick != '1) begin
        since_tick <= since_tick + 1'b1;
      end
      // A re-phase restarts count, and no reference comes within the next
      // three cycles, so count reaches SETTLE_COUNT in the last of them.
      // Settling carries on only from a cycle in LOCKED: the first two
      // cycles after a re-phase always are (the next edge comes at least two
      // clocks after the re-phase's, and the countdown is far from its fire),
      // so only the last can be the first of HOLDOVER. The flywheel stops
      // while not running and starts afresh.
      if (!tick_bus.run) begin
        settling <= 1'b0;
      end else if (rephase) begin
        settling <= 1'b1;
      end else if (!tick_bus.in_locked || (meas_bus.count >= SETTLE_COUNT)) begin
        settling <= 1'b0;
      end
      if (tick_bus.start) begin
        fw_count <= NOM_COUNT_START;
      end else if (tick_bus.run) begin
        if (rephase) begin
          fw_count <= meas_bus.win_hi - 1'b1;
        end else if (fire) begin
          fw_count <= step_count;
        end else if (track) begin
          fw_count <= track_count;
        end else begin
          fw_count <= fw_count - 1'b1;
        end
      end
    end
  end

  // Loaded at the enabling edge before any use.
  always_ff @(posedge clk) begin
    if (tick_bus.start) begin
      fw_period <= NOM_FX;
      fw_frac   <= '0;
    end else if (tick_bus.run) begin
      if (tick_bus.in_locked || tick_bus.lock) begin
        fw_period <= meas_bus.avg;
      end
      if (rephase) begin
        fw_frac <= '0;
      end else if (fire) begin
        fw_frac <= frac_sum[FRAC_W-1:0];
      end
    end
  end

  assign tick_bus.fire        = fire;
  assign tick_bus.window_open = (fw_count <= meas_bus.two_w);
  assign tick_bus.period      = fw_period;

endmodule
