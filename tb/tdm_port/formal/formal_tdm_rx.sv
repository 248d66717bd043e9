// Formal harness of tdm_rx: any BCLK, FSYNC, SDIN, enable, format and reset,
// and the receiver's rules of the specification on rx_frame, rx_pcm,
// rx_valid and the status outputs, with the framer's properties.
module formal_tdm_rx
  import tdm_port_pkg::*;
#(
    parameter int unsigned N_CH     = 2,
    parameter int unsigned SAMPLE_W = 16
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    bclk,
    input logic                    fsync,
    input logic                    sdin,
    input logic                    enable,
    input logic [ CFG_SLOTS_W-1:0] cfg_slots,
    input logic [SLOT_WIDTH_W-1:0] cfg_slot_width,
    input logic                    cfg_delay,
    input logic                    cfg_fsync_edge,
    input logic                    cfg_sample_edge
);

  localparam int unsigned PCM_W = N_CH * SAMPLE_W;

  logic [PCM_W-1:0] rx_pcm;
  logic             rx_frame;
  logic             rx_valid;
  logic             rx_sync_err;
  logic             rx_bclk_loss;
  logic             rx_cfg_err;

  tdm_rx #(
      .N_CH    (N_CH),
      .SAMPLE_W(SAMPLE_W)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .bclk           (bclk),
      .fsync          (fsync),
      .sdin           (sdin),
      .enable         (enable),
      .cfg_slots      (cfg_slots),
      .cfg_slot_width (cfg_slot_width),
      .cfg_delay      (cfg_delay),
      .cfg_fsync_edge (cfg_fsync_edge),
      .cfg_sample_edge(cfg_sample_edge),
      .rx_pcm         (rx_pcm),
      .rx_frame       (rx_frame),
      .rx_valid       (rx_valid),
      .rx_sync_err    (rx_sync_err),
      .rx_bclk_loss   (rx_bclk_loss),
      .rx_cfg_err     (rx_cfg_err)
  );

  // The proof starts in reset; the harness's own age counter is the one
  // register with an initial value (a formal-only construct). The state is
  // defined from cycle 1 on, and a previous cycle's from cycle 2 on.
  logic [1:0] age_q = 2'd0;
  logic       valid;
  logic       valid_prev;

  always_ff @(posedge clk) begin
    if (age_q != 2'd2) begin
      age_q <= age_q + 2'd1;
    end
  end

  assign valid      = (age_q != 2'd0);
  assign valid_prev = (age_q == 2'd2);

  // The port is off after an edge that samples reset or enable low.
  logic             rst_low_q;
  logic             off_q;
  logic             off_prev_q;
  logic             running_q;
  logic [PCM_W-1:0] rx_pcm_q;
  logic             rx_frame_q;
  logic             rx_valid_q;
  logic             rx_sync_err_q;
  logic             rx_bclk_loss_q;
  // Complete frames (rx_frame without a BCLK loss) since enable, the last
  // sync error or the last BCLK loss, up to two.
  logic [      1:0] frames_q;
  logic             complete;
  logic             frames_clear;

  assign complete     = rx_frame && !rx_bclk_loss;
  assign frames_clear = rst_low_q || !running_q || rx_sync_err || rx_bclk_loss;

  always_ff @(posedge clk) begin
    rst_low_q      <= !rst_n;
    off_q          <= !rst_n || !enable;
    off_prev_q     <= off_q;
    running_q      <= u_dut.frame_bus.running;
    rx_pcm_q       <= rx_pcm;
    rx_frame_q     <= rx_frame;
    rx_valid_q     <= rx_valid;
    rx_sync_err_q  <= rx_sync_err;
    rx_bclk_loss_q <= rx_bclk_loss;
    if (frames_clear) begin
      frames_q <= 2'd0;
    end else if (complete && (frames_q != 2'd2)) begin
      frames_q <= frames_q + 2'd1;
    end
  end

  // The channels of rx_pcm at or beyond the captured slot count.
  logic [PCM_W-1:0] unused_channels;

  always_comb begin
    for (int unsigned ch = 0; ch < N_CH; ch++) begin
      unused_channels[ch*SAMPLE_W+:SAMPLE_W] =
          (ch > 32'(u_dut.u_framer.slots_m1_q)) ? rx_pcm[ch*SAMPLE_W+:SAMPLE_W] : '0;
    end
  end

  // The framer's properties.
  formal_tdm_framer_props #(
      .N_CH(N_CH)
  ) u_framer_props (
      .clk          (clk),
      .valid        (valid),
      .valid_prev   (valid_prev),
      .state_q      (u_dut.u_framer.state_q),
      .slots_m1_q   (u_dut.u_framer.slots_m1_q),
      .width_q      (u_dut.u_framer.width_q),
      .delay_q      (u_dut.u_framer.delay_q),
      .fsync_rise_q (u_dut.u_framer.fsync_rise_q),
      .sample_rise_q(u_dut.u_framer.sample_rise_q),
      .pos_slot_q   (u_dut.u_framer.pos_slot_q),
      .pos_idx_q    (u_dut.u_framer.pos_idx_q),
      .idle_cnt_q   (u_dut.u_frontend.idle_cnt_q)
  );

  // verilog_format: off
  // Reset is applied in the first cycle; afterwards it may come at any time.
  m_reset_first: assume property (@(posedge clk) valid || !rst_n);

  // Status pulses are one clock wide.
  p_rx_frame_pulse: assert property (@(posedge clk)
      !valid_prev || !(rx_frame_q && rx_frame));
  p_sync_err_pulse: assert property (@(posedge clk)
      !valid_prev || !(rx_sync_err_q && rx_sync_err));
  p_bclk_loss_pulse: assert property (@(posedge clk)
      !valid_prev || !(rx_bclk_loss_q && rx_bclk_loss));

  // Every output is 0 in reset and from one clock after enable falls until
  // the next enable; the cfg-error level only while enabled.
  p_reset_outputs: assert property (@(posedge clk)
      !valid || !rst_low_q || ((rx_pcm == '0) && !rx_frame && !rx_valid && !rx_sync_err
      && !rx_bclk_loss && !rx_cfg_err));
  p_off_outputs: assert property (@(posedge clk)
      !valid_prev || !off_prev_q || ((rx_pcm == '0) && !rx_frame && !rx_valid
      && !rx_sync_err && !rx_bclk_loss));
  p_cfg_err_enabled: assert property (@(posedge clk)
      !valid || !off_q || !rx_cfg_err);

  // rx_pcm changes only in a cycle in which rx_frame is high, or to 0 one
  // clock after the port stops or in reset.
  p_pcm_changes: assert property (@(posedge clk)
      !valid_prev || (rx_pcm == rx_pcm_q) || rx_frame
      || ((rx_pcm == '0) && (rst_low_q || !running_q)));
  // At every rx_frame the channels at or beyond the captured slot count are 0.
  p_pcm_unused_zero: assert property (@(posedge clk)
      !valid || !rx_frame || (unused_channels == '0));
  // A BCLK loss gives a silence frame in the cycle of rx_bclk_loss.
  p_silence_frame: assert property (@(posedge clk)
      !valid || !rx_bclk_loss || (rx_frame && (rx_pcm == '0)));

  // rx_valid rises only with the rx_frame of the second consecutive complete
  // frame, and always with it; it falls only with a sync error, a BCLK loss,
  // one clock after the port stops, or in reset.
  p_valid_rise: assert property (@(posedge clk)
      !valid_prev || rx_valid_q || !rx_valid || (complete && (frames_q != 2'd0)));
  p_valid_rise_due: assert property (@(posedge clk)
      !valid_prev || frames_clear || !complete || (frames_q == 2'd0) || rx_valid);
  p_valid_fall: assert property (@(posedge clk)
      !valid_prev || !rx_valid_q || rx_valid || rx_sync_err || rx_bclk_loss || rst_low_q
      || !running_q);

  // The deframer's count of complete frames never passes 2.
  p_good_count: assert property (@(posedge clk)
      !valid || (u_dut.u_deframer.good_cnt_q <= 2'd2));

  // Reachability of the cases the properties are about.
  c_complete_frame: cover property (@(posedge clk)
      valid && complete && (rx_pcm != '0));
  c_sync_err_framed: cover property (@(posedge clk)
      valid && rx_sync_err && (u_dut.u_framer.state_q == ST_RUN));
  c_stopped_silence: cover property (@(posedge clk)
      valid_prev && (rx_pcm_q != '0) && (rx_pcm == '0) && !rx_frame);

  // verilog_format: on

endmodule
