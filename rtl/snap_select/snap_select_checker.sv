// Assertions on the snap_select top level: output timing, status pulses, the
// idle write channels and the integrator's protocol. Bound to snap_select.
module snap_select_checker
  import snap_select_pkg::*;
#(
    parameter int unsigned N_OUTPUTS = 16,
    parameter int unsigned SAMPLE_W  = 24,
    parameter int unsigned XFADE_LEN = 64
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          sample_tick,
    input logic [N_OUTPUTS*SAMPLE_W-1:0] out_pcm,
    input logic                          out_tick,
    input logic                          fetch,
    input logic                          take,
    input logic                          fetch_done,
    input logic                          salvo_err,
    input logic                          take_done,
    input logic                          take_late,
    input logic                          fetch_busy,
    input logic                          shadow_valid,
    input logic                          xfade_active,
    input logic                          m_axi_awvalid,
    input logic                          m_axi_wvalid,
    input logic                          m_axi_bready,
    input logic                          m_axi_arvalid,
    input logic                          m_axi_rready
);

  // verilog_format: off
  // The output register loads one clock after the tick edge, and only then.
  a_out_pcm_on_tick: assert property (@(posedge clk) disable iff (!rst_n)
      $changed(out_pcm) && $past(rst_n) |-> $past(sample_tick, 2))
    else $error("out_pcm changed without a tick two clocks before");

  a_out_tick_latency: assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && $past(rst_n, 2) |-> out_tick == $past(sample_tick, 2))
    else $error("out_tick is not sample_tick delayed by two clocks");

  a_fetch_done_pulse: assert property (@(posedge clk) disable iff (!rst_n)
      fetch_done |=> !fetch_done)
    else $error("fetch_done longer than one clock");

  a_take_done_pulse: assert property (@(posedge clk) disable iff (!rst_n)
      take_done |=> !take_done)
    else $error("take_done longer than one clock");

  a_salvo_err_with_done: assert property (@(posedge clk) disable iff (!rst_n)
      salvo_err |-> fetch_done)
    else $error("salvo_err without fetch_done");

  a_take_late_with_done: assert property (@(posedge clk) disable iff (!rst_n)
      take_late |-> take_done)
    else $error("take_late without take_done");

  // A take is applied on a tick edge; take_done follows in the next cycle.
  a_take_done_after_tick: assert property (@(posedge clk) disable iff (!rst_n)
      take_done |-> $past(sample_tick))
    else $error("take_done not in the cycle after a tick");

  a_busy_ends_with_done: assert property (@(posedge clk) disable iff (!rst_n)
      $fell(fetch_busy) && $past(rst_n) |-> $past(fetch_done))
    else $error("fetch_busy fell without fetch_done");

  a_done_while_busy: assert property (@(posedge clk) disable iff (!rst_n)
      fetch_done |-> fetch_busy)
    else $error("fetch_done outside a fetch");

  a_shadow_valid_rises_on_accept: assert property (@(posedge clk) disable iff (!rst_n)
      $rose(shadow_valid) && $past(rst_n) |-> fetch_done && !salvo_err)
    else $error("shadow_valid rose without an accepted salvo");

  a_shadow_invalid_after_reject: assert property (@(posedge clk) disable iff (!rst_n)
      salvo_err |-> !shadow_valid)
    else $error("shadow_valid high with a rejected salvo");

  a_xfade_active_on_tick: assert property (@(posedge clk) disable iff (!rst_n)
      $changed(xfade_active) && $past(rst_n) |-> $past(sample_tick))
    else $error("xfade_active changed away from a tick edge");

  // A hard cut has no ramp to be in.
  if (XFADE_LEN == 1) begin : gen_hard_cut_checks
    a_hard_cut_never_active: assert property (@(posedge clk) disable iff (!rst_n)
        !xfade_active)
      else $error("xfade_active with XFADE_LEN = 1");
  end

  // The master never writes.
  a_write_channels_idle: assert property (@(posedge clk) disable iff (!rst_n)
      !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready)
    else $error("write channel not idle");

  a_no_read_traffic_when_idle: assert property (@(posedge clk) disable iff (!rst_n)
      !fetch_busy |-> !m_axi_arvalid && !m_axi_rready)
    else $error("AXI read traffic outside a fetch");

  a_outputs_known: assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({out_pcm, out_tick, fetch_done, salvo_err, take_done, take_late,
                   fetch_busy, shadow_valid, xfade_active}))
    else $error("unknown value on an output out of reset");

  // The integrator's protocol.
  a_tick_spacing: assert property (@(posedge clk) disable iff (!rst_n)
      sample_tick |=> !sample_tick [* (MIN_TICK_SPACING - 1)])
    else $error("sample_tick pulses closer than %0d clocks", MIN_TICK_SPACING);

  a_fetch_pulse: assert property (@(posedge clk) disable iff (!rst_n)
      fetch |=> !fetch)
    else $error("fetch longer than one clock");

  a_take_pulse: assert property (@(posedge clk) disable iff (!rst_n)
      take |=> !take)
    else $error("take longer than one clock");

  a_no_fetch_while_busy: assert property (@(posedge clk) disable iff (!rst_n)
      fetch |-> !fetch_busy)
    else $error("fetch while fetch_busy");
  // verilog_format: on

endmodule

bind snap_select snap_select_checker #(
    .N_OUTPUTS(N_OUTPUTS),
    .SAMPLE_W (SAMPLE_W),
    .XFADE_LEN(XFADE_LEN)
) u_snap_select_checker (.*);
