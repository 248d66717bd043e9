// Formal harness of tdm_tx: any BCLK, FSYNC, enable, format, slot mask,
// samples, loads and reset, and the transmitter's rules of the specification
// on sdout, sdout_en, underrun, overrun and the status outputs, with the
// framer's properties.
module formal_tdm_tx
  import tdm_port_pkg::*;
#(
    parameter int unsigned N_CH     = 2,
    parameter int unsigned SAMPLE_W = 16
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     bclk,
    input logic                     fsync,
    input logic                     enable,
    input logic [  CFG_SLOTS_W-1:0] cfg_slots,
    input logic [ SLOT_WIDTH_W-1:0] cfg_slot_width,
    input logic                     cfg_delay,
    input logic                     cfg_fsync_edge,
    input logic                     cfg_sample_edge,
    input logic [         N_CH-1:0] cfg_slot_en,
    input logic [N_CH*SAMPLE_W-1:0] tx_pcm,
    input logic                     tx_load
);

  localparam int unsigned SLOT_IDX_W = clog2_min1(N_CH);

  logic sdout;
  logic sdout_en;
  logic tx_active;
  logic tx_underrun;
  logic tx_overrun;
  logic tx_sync_err;
  logic tx_bclk_loss;
  logic tx_cfg_err;

  tdm_tx #(
      .N_CH    (N_CH),
      .SAMPLE_W(SAMPLE_W)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .bclk           (bclk),
      .fsync          (fsync),
      .enable         (enable),
      .cfg_slots      (cfg_slots),
      .cfg_slot_width (cfg_slot_width),
      .cfg_delay      (cfg_delay),
      .cfg_fsync_edge (cfg_fsync_edge),
      .cfg_sample_edge(cfg_sample_edge),
      .cfg_slot_en    (cfg_slot_en),
      .tx_pcm         (tx_pcm),
      .tx_load        (tx_load),
      .sdout          (sdout),
      .sdout_en       (sdout_en),
      .tx_active      (tx_active),
      .tx_underrun    (tx_underrun),
      .tx_overrun     (tx_overrun),
      .tx_sync_err    (tx_sync_err),
      .tx_bclk_loss   (tx_bclk_loss),
      .tx_cfg_err     (tx_cfg_err)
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

  // The framer's last bit index of the captured slot width and its RUN state.
  logic [BIT_IDX_W-1:0] last_idx;
  logic                 in_run;

  assign last_idx = slot_last_idx(u_dut.u_framer.width_q);
  assign in_run   = (u_dut.u_framer.state_q == ST_RUN);

  // The port is off after an edge that samples reset or enable low; the
  // enable edge samples enable high while off and captures the slot mask.
  logic            port_on_q;
  logic [N_CH-1:0] slot_en_h_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      port_on_q <= 1'b0;
    end else begin
      port_on_q <= 1'b1;
      if (!port_on_q) begin
        slot_en_h_q <= cfg_slot_en;
      end
    end
  end

  // The previous cycle's signals.
  logic                  rst_low_q;
  logic                  off_q;
  logic                  off_prev_q;
  logic                  running_q;
  logic                  sdout_q;
  logic                  sdout_en_q;
  logic                  launch_q;
  logic                  launch_framed_q;
  logic                  bclk_loss_q;
  logic                  tx_underrun_q;
  logic                  tx_overrun_q;
  logic                  tx_sync_err_q;
  logic                  tx_bclk_loss_q;
  logic                  sample_q;
  logic                  load_q;
  logic                  tx_load_q;
  // The slot of the bit the last launching edge sent.
  logic [SLOT_IDX_W-1:0] sent_slot_q;

  always_ff @(posedge clk) begin
    rst_low_q       <= !rst_n;
    off_q           <= !rst_n || !enable;
    off_prev_q      <= off_q;
    running_q       <= u_dut.frame_bus.running;
    sdout_q         <= sdout;
    sdout_en_q      <= sdout_en;
    launch_q        <= u_dut.frame_bus.launch;
    launch_framed_q <= u_dut.frame_bus.launch && u_dut.frame_bus.launch_framed;
    bclk_loss_q     <= u_dut.frame_bus.bclk_loss;
    tx_underrun_q   <= tx_underrun;
    tx_overrun_q    <= tx_overrun;
    tx_sync_err_q   <= tx_sync_err;
    tx_bclk_loss_q  <= tx_bclk_loss;
    sample_q        <= u_dut.frame_bus.sample;
    load_q          <= tx_load && u_dut.frame_bus.running;
    tx_load_q       <= tx_load;
    if (u_dut.frame_bus.launch) begin
      sent_slot_q <= u_dut.frame_bus.launch_slot;
    end
  end

  // A frame start at the edge that ended the previous cycle: a sampling edge
  // after which the framer is in RUN at the frame's last bit.
  logic frame_start;
  assign frame_start = sample_q && in_run && (u_dut.u_framer.pos_slot_q == u_dut.u_framer.slots_m1_q)
      && (u_dut.u_framer.pos_idx_q == last_idx);

  // A frame start in this cycle's sampling edge strobe: the bit sampled now
  // is the frame's last, (S-1, W-1), in RUN.
  logic frame_start_strobe;
  assign frame_start_strobe = u_dut.frame_bus.sample && u_dut.frame_bus.sample_framed
      && (u_dut.frame_bus.sample_slot == u_dut.frame_bus.slots_m1)
      && (u_dut.frame_bus.sample_idx == last_idx);

  // The holding register's fill by the table of the specification: full from
  // a load until the next frame start, empty at the port's start; and the
  // pulses that table gives for the next cycle.
  logic full_q;
  logic expect_underrun_q;
  logic expect_overrun_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !u_dut.frame_bus.running) begin
      full_q            <= 1'b0;
      expect_underrun_q <= 1'b0;
      expect_overrun_q  <= 1'b0;
    end else begin
      expect_underrun_q <= frame_start_strobe && !full_q && !tx_load;
      expect_overrun_q  <= tx_load && full_q;
      if (frame_start_strobe) begin
        full_q <= 1'b0;
      end else if (tx_load) begin
        full_q <= 1'b1;
      end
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
  // The integrator's protocol: tx_load is a one-clock strobe.
  m_load_one_clock: assume property (@(posedge clk) !valid_prev || !(tx_load_q && tx_load));

  // Status pulses are one clock wide.
  p_underrun_pulse: assert property (@(posedge clk)
      !valid_prev || !(tx_underrun_q && tx_underrun));
  p_overrun_pulse: assert property (@(posedge clk)
      !valid_prev || !(tx_overrun_q && tx_overrun));
  p_sync_err_pulse: assert property (@(posedge clk)
      !valid_prev || !(tx_sync_err_q && tx_sync_err));
  p_bclk_loss_pulse: assert property (@(posedge clk)
      !valid_prev || !(tx_bclk_loss_q && tx_bclk_loss));

  // Every output is 0 in reset and from one clock after enable falls until
  // the next enable; the cfg-error level only while enabled.
  p_reset_outputs: assert property (@(posedge clk)
      !valid || !rst_low_q || (!sdout && !sdout_en && !tx_active && !tx_underrun
      && !tx_overrun && !tx_sync_err && !tx_bclk_loss && !tx_cfg_err));
  p_off_outputs: assert property (@(posedge clk)
      !valid_prev || !off_prev_q || (!sdout && !sdout_en && !tx_active && !tx_underrun
      && !tx_overrun && !tx_sync_err && !tx_bclk_loss));
  p_cfg_err_enabled: assert property (@(posedge clk)
      !valid || !off_q || !tx_cfg_err);

  // sdout_en only in the bits of enabled slots, by the mask captured at the
  // enable edge; sdout low while sdout_en is low.
  p_sdout_en_slot: assert property (@(posedge clk)
      !valid || !sdout_en || slot_en_h_q[sent_slot_q]);
  p_sdout_quiet: assert property (@(posedge clk)
      !valid || sdout_en || !sdout);
  // sdout and sdout_en change only in the cycle after a launching edge, or to
  // 0 at a BCLK loss, one clock after the port stops, or in reset; sdout_en
  // rises only at a launch in RUN.
  p_sdout_changes: assert property (@(posedge clk)
      !valid_prev || ((sdout == sdout_q) && (sdout_en == sdout_en_q)) || launch_q
      || (!sdout && !sdout_en && (bclk_loss_q || !running_q || rst_low_q)));
  p_sdout_en_rise: assert property (@(posedge clk)
      !valid_prev || sdout_en_q || !sdout_en || launch_framed_q);

  // tx_underrun only in the cycle after a frame start, tx_overrun only in the
  // cycle after a load; each exactly by the holding register's table. At an
  // edge that samples enable low the events of the cycle before still count,
  // but the framer has already left RUN, so the frame start is not seen there.
  p_underrun_after_start: assert property (@(posedge clk)
      !valid || !tx_underrun || frame_start || off_q);
  p_overrun_after_load: assert property (@(posedge clk)
      !valid || !tx_overrun || load_q);
  p_underrun_rule: assert property (@(posedge clk)
      !valid || (tx_underrun == expect_underrun_q));
  p_overrun_rule: assert property (@(posedge clk)
      !valid || (tx_overrun == expect_overrun_q));

  // Reachability of the cases the properties are about.
  c_sdout_driven: cover property (@(posedge clk) valid && sdout_en && sdout);
  c_underrun: cover property (@(posedge clk) valid && tx_underrun);
  c_loaded_frame: cover property (@(posedge clk) valid && frame_start && !tx_underrun);
  c_overrun: cover property (@(posedge clk) valid && tx_overrun);
  c_sync_err_active: cover property (@(posedge clk) valid && tx_sync_err && sdout_en);

  // verilog_format: on

endmodule
