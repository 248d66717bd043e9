// Formal properties of tdm_framer shared by the tdm_rx and tdm_tx harnesses:
// the captured format stable and legal, the state legal, the position within
// the frame in RUN and the BCLK loss count in range.
module formal_tdm_framer_props
  import tdm_port_pkg::*;
#(
    parameter  int unsigned N_CH       = 2,
    localparam int unsigned SLOT_IDX_W = clog2_min1(N_CH)
) (
    input logic                           clk,
    // The state is defined from cycle 1 on, and a previous cycle's from cycle 2 on.
    input logic                           valid,
    input logic                           valid_prev,
    input framer_state_e                  state_q,
    input logic          [SLOT_IDX_W-1:0] slots_m1_q,
    input slot_width_e                    width_q,
    input logic                           delay_q,
    input logic                           fsync_rise_q,
    input logic                           sample_rise_q,
    input logic          [SLOT_IDX_W-1:0] pos_slot_q,
    input logic          [ BIT_IDX_W-1:0] pos_idx_q,
    input logic          [IDLE_CNT_W-1:0] idle_cnt_q
);

  // The framer's last bit index of the captured slot width.
  logic [BIT_IDX_W-1:0] last_idx;
  logic                 framer_running;
  logic                 framer_held;

  assign last_idx = slot_last_idx(width_q);
  assign framer_running = (state_q == ST_WAIT) || (state_q == ST_HUNT) || (state_q == ST_RUN);
  assign framer_held = framer_running || (state_q == ST_CFG_ERR);

  // The captured format of the previous cycle.
  logic        [SLOT_IDX_W-1:0] slots_m1_prev_q;
  slot_width_e                  width_prev_q;
  logic                         delay_prev_q;
  logic                         fsync_rise_prev_q;
  logic                         sample_rise_prev_q;
  logic                         framer_held_q;

  always_ff @(posedge clk) begin
    slots_m1_prev_q    <= slots_m1_q;
    width_prev_q       <= width_q;
    delay_prev_q       <= delay_q;
    fsync_rise_prev_q  <= fsync_rise_q;
    sample_rise_prev_q <= sample_rise_q;
    framer_held_q      <= framer_held;
  end

  // verilog_format: off
  // The captured format is stable while running or in CFG_ERR and legal while
  // running; in RUN the position is within the frame.
  p_cfg_stable: assert property (@(posedge clk)
      !valid_prev || !framer_held_q || !framer_held
      || ((slots_m1_q == slots_m1_prev_q) && (width_q == width_prev_q)
      && (delay_q == delay_prev_q) && (fsync_rise_q == fsync_rise_prev_q)
      && (sample_rise_q == sample_rise_prev_q)));
  p_cfg_legal: assert property (@(posedge clk)
      !valid || !framer_running || ((32'(slots_m1_q) < N_CH) && (width_q != 2'd3)));
  p_position_in_frame: assert property (@(posedge clk)
      !valid || (state_q != ST_RUN)
      || ((pos_slot_q <= slots_m1_q) && (pos_idx_q <= last_idx)));
  p_state_legal: assert property (@(posedge clk)
      !valid || (state_q <= ST_RUN));
  // The BCLK loss count never passes 4096.
  p_idle_count: assert property (@(posedge clk)
      !valid || (idle_cnt_q <= IDLE_CNT_W'(BCLK_LOSS_CLKS)));
  // verilog_format: on

endmodule
