// Flat-port test wrapper of tdm_framer: the bit-clock and frame interfaces are
// instantiated here; the testbench plays the front end (edge strobes, FSYNC and
// the loss timeout) and every member of the frame interface is an output.
module tb_tdm_framer
  import tdm_port_pkg::*;
#(
    parameter  int unsigned N_CH       = 8,
    localparam int unsigned SLOT_IDX_W = clog2_min1(N_CH)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    enable,
    input  logic [ CFG_SLOTS_W-1:0] cfg_slots,
    input  logic [SLOT_WIDTH_W-1:0] cfg_slot_width,
    input  logic                    cfg_delay,
    input  logic                    cfg_fsync_edge,
    input  logic                    cfg_sample_edge,
    // tdm_bclk_if, the front end's members and the framer's run level
    input  logic                    bclk_rise,
    input  logic                    bclk_fall,
    input  logic                    fsync,
    input  logic                    timeout,
    output logic                    monitor,
    // tdm_frame_if
    output logic                    running,
    output logic [  SLOT_IDX_W-1:0] slots_m1,
    output logic [SLOT_WIDTH_W-1:0] width,
    output logic                    sample,
    output logic                    sample_framed,
    output logic [  SLOT_IDX_W-1:0] sample_slot,
    output logic [   BIT_IDX_W-1:0] sample_idx,
    output logic                    frame_good,
    output logic                    sync_err,
    output logic                    bclk_loss,
    output logic                    launch,
    output logic                    launch_framed,
    output logic [  SLOT_IDX_W-1:0] launch_slot,
    output logic [   BIT_IDX_W-1:0] launch_idx,
    // status
    output logic                    sync_err_status,
    output logic                    bclk_loss_status,
    output logic                    cfg_err_status
);

  // FSYNC is the framer's only line; the transmitter's bus width serves.
  tdm_bclk_if #(.LINES(TX_LINES)) bclk_bus ();
  tdm_frame_if #(.N_CH(N_CH)) frame_bus ();

  assign bclk_bus.bclk_rise         = bclk_rise;
  assign bclk_bus.bclk_fall         = bclk_fall;
  assign bclk_bus.lines[LINE_FSYNC] = fsync;
  assign bclk_bus.timeout           = timeout;
  assign monitor                    = bclk_bus.monitor;

  assign running                    = frame_bus.running;
  assign slots_m1                   = frame_bus.slots_m1;
  assign width                      = frame_bus.width;
  assign sample                     = frame_bus.sample;
  assign sample_framed              = frame_bus.sample_framed;
  assign sample_slot                = frame_bus.sample_slot;
  assign sample_idx                 = frame_bus.sample_idx;
  assign frame_good                 = frame_bus.frame_good;
  assign sync_err                   = frame_bus.sync_err;
  assign bclk_loss                  = frame_bus.bclk_loss;
  assign launch                     = frame_bus.launch;
  assign launch_framed              = frame_bus.launch_framed;
  assign launch_slot                = frame_bus.launch_slot;
  assign launch_idx                 = frame_bus.launch_idx;

  tdm_framer #(
      .N_CH(N_CH)
  ) u_framer (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (enable),
      .cfg_slots       (cfg_slots),
      .cfg_slot_width  (cfg_slot_width),
      .cfg_delay       (cfg_delay),
      .cfg_fsync_edge  (cfg_fsync_edge),
      .cfg_sample_edge (cfg_sample_edge),
      .bclk_bus        (bclk_bus.framer),
      .frame_bus       (frame_bus.framer),
      .sync_err_status (sync_err_status),
      .bclk_loss_status(bclk_loss_status),
      .cfg_err_status  (cfg_err_status)
  );

endmodule
