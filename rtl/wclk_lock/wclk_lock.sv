// wclk-lock top level: a word-clock lock detector that generates sample_tick,
// free-running at a nominal rate, locked to the word clock, or holding the
// last averaged period. Flat ports, parameter checks and the wiring of the units.
module wclk_lock
  import wclk_lock_pkg::*;
#(
    parameter  int unsigned CLK_FREQ_HZ     = 300_000_000,
    parameter  int unsigned NOMINAL_RATE_HZ = 48_000,
    parameter  int unsigned LOCK_COUNT      = 8,
    parameter  int unsigned LOSS_COUNT      = 2,
    parameter  int unsigned TOLERANCE       = 8,
    parameter  int unsigned GLITCH_LEN      = 4,
    parameter  int unsigned PERIOD_W        = 16,
    localparam int unsigned AVG_W           = PERIOD_W + FRAC_W
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // word clock, asynchronous to clk
    input  logic                    wclk,
    // control, sampled when enable rises
    input  logic                    enable,
    input  logic                    cfg_falling_edge,
    // ticks
    output logic                    sample_tick,
    // status
    output logic [LOCK_STATE_W-1:0] lock_state,
    output logic                    locked,
    output logic                    holdover,
    output logic [       AVG_W-1:0] period,
    output logic [      RATE_W-1:0] rate,
    output logic                    err_glitch,
    output logic                    err_window,
    output logic                    err_range,
    output logic                    err_missing
);

  // PERIOD_W must hold the period of the slowest word clock measured.
  localparam int unsigned PERIOD_W_MIN = period_w_min(CLK_FREQ_HZ);

  // Parameter ranges of the specification; an illegal value stops elaboration.
  if (CLK_FREQ_HZ < 50_000_000 || CLK_FREQ_HZ > 600_000_000) begin : gen_check_clk_freq_hz
    $error("wclk_lock: CLK_FREQ_HZ = %0d, legal range 50000000 to 600000000", CLK_FREQ_HZ);
  end
  if (NOMINAL_RATE_HZ < 8_000 || NOMINAL_RATE_HZ > 192_000) begin : gen_check_nominal_rate_hz
    $error("wclk_lock: NOMINAL_RATE_HZ = %0d, legal range 8000 to 192000", NOMINAL_RATE_HZ);
  end
  if (LOCK_COUNT < 1 || LOCK_COUNT > 255) begin : gen_check_lock_count
    $error("wclk_lock: LOCK_COUNT = %0d, legal range 1 to 255", LOCK_COUNT);
  end
  if (LOSS_COUNT < 1 || LOSS_COUNT > 16) begin : gen_check_loss_count
    $error("wclk_lock: LOSS_COUNT = %0d, legal range 1 to 16", LOSS_COUNT);
  end
  if (TOLERANCE < 1 || TOLERANCE > 128) begin : gen_check_tolerance
    $error("wclk_lock: TOLERANCE = %0d, legal range 1 to 128", TOLERANCE);
  end
  if (GLITCH_LEN < 1 || GLITCH_LEN > 16) begin : gen_check_glitch_len
    $error("wclk_lock: GLITCH_LEN = %0d, legal range 1 to 16", GLITCH_LEN);
  end
  if (PERIOD_W < PERIOD_W_MIN || PERIOD_W > 24) begin : gen_check_period_w
    $error(
        "wclk_lock: PERIOD_W = %0d, legal range %0d to 24 at CLK_FREQ_HZ = %0d",
        PERIOD_W,
        PERIOD_W_MIN,
        CLK_FREQ_HZ
    );
  end

  lock_state_e state;
  rate_e       rate_code;

  wl_edge_if edge_bus ();
  wl_meas_if #(.PERIOD_W(PERIOD_W)) meas_bus ();
  wl_tick_if #(.PERIOD_W(PERIOD_W)) tick_bus ();

  wl_input_cond #(
      .GLITCH_LEN(GLITCH_LEN)
  ) u_input_cond (
      .clk     (clk),
      .rst_n   (rst_n),
      .wclk    (wclk),
      .edge_bus(edge_bus.cond)
  );

  wl_period_meas #(
      .PERIOD_W (PERIOD_W),
      .TOLERANCE(TOLERANCE)
  ) u_period_meas (
      .clk     (clk),
      .rst_n   (rst_n),
      .meas_bus(meas_bus.meas)
  );

  wl_lock_fsm #(
      .LOCK_COUNT(LOCK_COUNT),
      .LOSS_COUNT(LOSS_COUNT)
  ) u_lock_fsm (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (enable),
      .cfg_falling_edge(cfg_falling_edge),
      .edge_bus        (edge_bus.fsm),
      .meas_bus        (meas_bus.fsm),
      .tick_bus        (tick_bus.fsm),
      .lock_state      (state),
      .locked          (locked),
      .holdover        (holdover),
      .err_glitch      (err_glitch),
      .err_window      (err_window),
      .err_range       (err_range),
      .err_missing     (err_missing)
  );

  wl_tick_gen #(
      .CLK_FREQ_HZ    (CLK_FREQ_HZ),
      .NOMINAL_RATE_HZ(NOMINAL_RATE_HZ),
      .PERIOD_W       (PERIOD_W)
  ) u_tick_gen (
      .clk        (clk),
      .rst_n      (rst_n),
      .tick_bus   (tick_bus.tick),
      .meas_bus   (meas_bus.tick),
      .sample_tick(sample_tick)
  );

  wl_rate_class #(
      .CLK_FREQ_HZ(CLK_FREQ_HZ),
      .PERIOD_W   (PERIOD_W)
  ) u_rate_class (
      .clk     (clk),
      .rst_n   (rst_n),
      .tick_bus(tick_bus.rate),
      .period  (period),
      .rate    (rate_code)
  );

  assign lock_state = state;
  assign rate       = rate_code;

endmodule
