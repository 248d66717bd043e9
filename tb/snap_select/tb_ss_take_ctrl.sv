// Flat-port test wrapper of ss_take_ctrl: the fetch-control and commit
// interfaces are instantiated here and every member it uses is a port.
module tb_ss_take_ctrl (
    input  logic clk,
    input  logic rst_n,
    input  logic sample_tick,
    input  logic fetch,
    input  logic take,
    // ss_fetch_ctrl_if
    output logic fetch_ctrl_accept,
    output logic fetch_ctrl_start,
    input  logic fetch_ctrl_done,
    input  logic fetch_ctrl_err,
    // ss_commit_if, the members of the ctrl modport
    output logic commit_bus_commit,
    output logic commit_bus_pending,
    input  logic commit_bus_shadow_valid,
    // status
    output logic fetch_busy,
    output logic take_done,
    output logic take_late
);

  // The tables are not in this test, so the bus is sized for one output and
  // its table members are tied off.
  localparam int unsigned TIE_OFF_OUTPUTS = 1;

  ss_fetch_ctrl_if fetch_ctrl_bus ();
  ss_commit_if #(.N_OUTPUTS(TIE_OFF_OUTPUTS)) commit_bus ();

  // The testbench plays salvo fetch and the tables' shadow_valid.
  assign fetch_ctrl_accept       = fetch_ctrl_bus.accept;
  assign fetch_ctrl_start        = fetch_ctrl_bus.start;
  assign fetch_ctrl_bus.done     = fetch_ctrl_done;
  assign fetch_ctrl_bus.err      = fetch_ctrl_err;
  assign commit_bus_commit       = commit_bus.commit;
  assign commit_bus_pending      = commit_bus.pending;
  assign commit_bus.shadow_valid = commit_bus_shadow_valid;
  assign commit_bus.shadow_entry = '0;
  assign commit_bus.active_entry = '0;

  ss_take_ctrl u_take_ctrl (
      .clk        (clk),
      .rst_n      (rst_n),
      .sample_tick(sample_tick),
      .fetch      (fetch),
      .take       (take),
      .fetch_ctrl (fetch_ctrl_bus.ctrl),
      .commit_bus (commit_bus.ctrl),
      .fetch_busy (fetch_busy),
      .take_done  (take_done),
      .take_late  (take_late)
  );

endmodule
