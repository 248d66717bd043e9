// Assertions on tdm_bclk_frontend: the synchronized BCLK and lines, the edge
// strobes, the BCLK loss timer and the integrator's edge spacing. Bound to
// tdm_bclk_frontend.
module tdm_bclk_frontend_checker
  import tdm_port_pkg::*;
#(
    parameter int unsigned LINES = RX_LINES
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  bclk,
    input logic [     LINES-1:0] lines_in,
    input logic                  bclk_rise,
    input logic                  bclk_fall,
    input logic [     LINES-1:0] lines,
    input logic                  timeout,
    input logic                  monitor,
    input logic                  bclk_sync,
    input logic [     LINES-1:0] lines_sync,
    input logic                  bclk_prev_q,
    input logic [IDLE_CNT_W-1:0] idle_cnt_q
);

  // A 5-clock BCLK phase seen through the synchronizer's one-clock uncertainty.
  localparam int unsigned MIN_STROBE_SPACING = 4;
  localparam int unsigned SPACING_CNT_W = 3;
  // The synchronizer's reset level may show one edge two clocks after reset, or
  // three where the first rank's capture went metastable; the strobes of the
  // first clocks after reset, up to the spacing after that edge, are exempt.
  localparam int unsigned RESET_EXEMPT_CLKS = 7;
  localparam logic [IDLE_CNT_W-1:0] IDLE_LAST = IDLE_CNT_W'(BCLK_LOSS_CLKS - 1);
  localparam logic [IDLE_CNT_W-1:0] IDLE_SATURATED = IDLE_CNT_W'(BCLK_LOSS_CLKS);

  logic                     edge_strobe;
  // Clocks since the last edge strobe, and since reset, both saturating.
  logic [SPACING_CNT_W-1:0] since_strobe_q;
  logic [SPACING_CNT_W-1:0] since_reset_q;
  // A timeout has come since the last edge strobe.
  logic                     timed_out_q;

  assign edge_strobe = bclk_rise || bclk_fall;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_strobe_q <= SPACING_CNT_W'(MIN_STROBE_SPACING);
      since_reset_q  <= '0;
      timed_out_q    <= 1'b0;
    end else begin
      if (edge_strobe) begin
        since_strobe_q <= '0;
      end else if (since_strobe_q < SPACING_CNT_W'(MIN_STROBE_SPACING)) begin
        since_strobe_q <= since_strobe_q + 1'b1;
      end
      if (since_reset_q != '1) begin
        since_reset_q <= since_reset_q + 1'b1;
      end
      if (edge_strobe) begin
        timed_out_q <= 1'b0;
      end else if (timeout) begin
        timed_out_q <= 1'b1;
      end
    end
  end

  // verilog_format: off
  a_strobes_exclusive: assert property (@(posedge clk) disable iff (!rst_n)
      !(bclk_rise && bclk_fall))
    else $error("bclk_rise and bclk_fall together");

  a_rise_pulse: assert property (@(posedge clk) disable iff (!rst_n)
      bclk_rise |=> !bclk_rise)
    else $error("bclk_rise longer than one clock");

  a_fall_pulse: assert property (@(posedge clk) disable iff (!rst_n)
      bclk_fall |=> !bclk_fall)
    else $error("bclk_fall longer than one clock");

  // BCLK and the lines through the same two flip-flop ranks. The first rank
  // takes a pin change at the first clock edge, or at the second where it went
  // metastable and resolved to the old level: each synchronized bit is its pin
  // of two or of three clocks earlier.
  a_bclk_sync_delay: assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && $past(rst_n, 2) && $past(rst_n, 3)
      |-> bclk_sync == $past(bclk, 2) || bclk_sync == $past(bclk, 3))
    else $error("bclk_sync %0b is not the BCLK pin of two or three clocks earlier", bclk_sync);

  a_lines_sync_delay: assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && $past(rst_n, 2) && $past(rst_n, 3)
      |-> ((lines_sync ^ $past(lines_in, 2)) & (lines_sync ^ $past(lines_in, 3))) == '0)
    else $error("lines_sync %b is not the line pins of two or three clocks earlier", lines_sync);

  a_lines_from_sync: assert property (@(posedge clk) disable iff (!rst_n)
      lines == lines_sync)
    else $error("lines %b differ from the synchronizer's %b", lines, lines_sync);

  a_prev_delay: assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> bclk_prev_q == $past(bclk_sync))
    else $error("bclk_prev_q is not bclk_sync one clock earlier");

  a_rise_strobe: assert property (@(posedge clk) disable iff (!rst_n)
      bclk_rise == (bclk_sync && !bclk_prev_q))
    else $error("bclk_rise %0b with bclk_sync %0b, bclk_prev_q %0b", bclk_rise, bclk_sync,
                bclk_prev_q);

  a_fall_strobe: assert property (@(posedge clk) disable iff (!rst_n)
      bclk_fall == (!bclk_sync && bclk_prev_q))
    else $error("bclk_fall %0b with bclk_sync %0b, bclk_prev_q %0b", bclk_fall, bclk_sync,
                bclk_prev_q);

  // The loss timer: clocks since the last edge cycle while monitor is high,
  // saturating at BCLK_LOSS_CLKS, and the timeout in the 4096th of them.
  a_idle_in_range: assert property (@(posedge clk) disable iff (!rst_n)
      idle_cnt_q <= IDLE_SATURATED)
    else $error("idle_cnt_q %0d above %0d", idle_cnt_q, BCLK_LOSS_CLKS);

  a_idle_zero_after_monitor_low: assert property (@(posedge clk) disable iff (!rst_n)
      !monitor |=> idle_cnt_q == '0)
    else $error("idle_cnt_q %0d after a cycle with monitor low", idle_cnt_q);

  a_idle_zero_after_edge: assert property (@(posedge clk) disable iff (!rst_n)
      edge_strobe |=> idle_cnt_q == '0)
    else $error("idle_cnt_q %0d after an edge cycle", idle_cnt_q);

  a_idle_counts: assert property (@(posedge clk) disable iff (!rst_n)
      monitor && !edge_strobe && idle_cnt_q != IDLE_SATURATED
          |=> idle_cnt_q == $past(idle_cnt_q) + 1'b1)
    else $error("idle_cnt_q %0d did not count from %0d", idle_cnt_q, $past(idle_cnt_q));

  a_idle_saturates: assert property (@(posedge clk) disable iff (!rst_n)
      monitor && !edge_strobe && idle_cnt_q == IDLE_SATURATED |=> idle_cnt_q == IDLE_SATURATED)
    else $error("idle_cnt_q left saturation without an edge cycle");

  a_timeout_when: assert property (@(posedge clk) disable iff (!rst_n)
      timeout == (monitor && idle_cnt_q == IDLE_LAST && !edge_strobe))
    else $error("timeout %0b with monitor %0b, idle_cnt_q %0d, edge strobe %0b", timeout,
                monitor, idle_cnt_q, edge_strobe);

  a_timeout_once: assert property (@(posedge clk) disable iff (!rst_n)
      timeout |-> !timed_out_q)
    else $error("a second timeout without an edge cycle between");

  a_timeout_pulse: assert property (@(posedge clk) disable iff (!rst_n)
      timeout |=> !timeout)
    else $error("timeout longer than one clock");

  // The integrator's protocol: BCLK phases of at least 5 clocks.
  a_strobe_spacing: assert property (@(posedge clk) disable iff (!rst_n)
      edge_strobe && since_reset_q >= SPACING_CNT_W'(RESET_EXEMPT_CLKS)
          |-> since_strobe_q >= SPACING_CNT_W'(MIN_STROBE_SPACING - 1))
    else $error("BCLK edge strobes closer than %0d clocks", MIN_STROBE_SPACING);

  a_outputs_known: assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({bclk_rise, bclk_fall, lines, timeout}))
    else $error("unknown front end output out of reset");
  // verilog_format: on

endmodule

bind tdm_bclk_frontend tdm_bclk_frontend_checker #(
    .LINES(LINES)
) u_tdm_bclk_frontend_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .bclk       (bclk),
    .lines_in   (lines_in),
    .bclk_rise  (bclk_bus.bclk_rise),
    .bclk_fall  (bclk_bus.bclk_fall),
    .lines      (bclk_bus.lines),
    .timeout    (bclk_bus.timeout),
    .monitor    (bclk_bus.monitor),
    .bclk_sync  (bclk_sync),
    .lines_sync (lines_sync),
    .bclk_prev_q(bclk_prev_q),
    .idle_cnt_q (idle_cnt_q)
);
