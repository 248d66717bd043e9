// Flat-port test wrapper of ss_salvo_tables: the entry-write and commit
// interfaces are instantiated here and every member is brought out as a port.
module tb_ss_salvo_tables
  import snap_select_pkg::*;
#(
    parameter int unsigned N_OUTPUTS = 16,
    parameter int unsigned AXI_DATA_W = 32,
    localparam int unsigned BYTES_PER_BEAT = AXI_DATA_W / SALVO_BYTE_W,
    localparam int unsigned BEAT_IDX_W = clog2_min1(beats_for(N_OUTPUTS, AXI_DATA_W))
) (
    input  logic                              clk,
    input  logic                              rst_n,
    // ss_entry_wr_if, wr_entry flattened in lane order
    input  logic                              entry_wr_invalidate,
    input  logic                              entry_wr_wr_en,
    input  logic [            BEAT_IDX_W-1:0] entry_wr_wr_beat,
    input  logic [BYTES_PER_BEAT*ENTRY_W-1:0] entry_wr_wr_entry,
    input  logic                              entry_wr_validate,
    // ss_commit_if, tables flattened in output order
    input  logic                              commit_bus_commit,
    output logic                              commit_bus_shadow_valid,
    output logic [     N_OUTPUTS*ENTRY_W-1:0] commit_bus_shadow_entry,
    output logic [     N_OUTPUTS*ENTRY_W-1:0] commit_bus_active_entry
);

  ss_entry_wr_if #(
      .N_OUTPUTS (N_OUTPUTS),
      .AXI_DATA_W(AXI_DATA_W)
  ) entry_wr_bus ();
  ss_commit_if #(.N_OUTPUTS(N_OUTPUTS)) commit_bus ();

  // The testbench plays salvo fetch and take control.
  assign entry_wr_bus.invalidate = entry_wr_invalidate;
  assign entry_wr_bus.wr_en      = entry_wr_wr_en;
  assign entry_wr_bus.wr_beat    = entry_wr_wr_beat;
  assign entry_wr_bus.wr_entry   = entry_wr_wr_entry;
  assign entry_wr_bus.validate   = entry_wr_validate;
  assign commit_bus.commit       = commit_bus_commit;

  assign commit_bus_shadow_valid = commit_bus.shadow_valid;
  assign commit_bus_shadow_entry = commit_bus.shadow_entry;
  assign commit_bus_active_entry = commit_bus.active_entry;

  ss_salvo_tables #(
      .N_OUTPUTS (N_OUTPUTS),
      .AXI_DATA_W(AXI_DATA_W)
  ) u_salvo_tables (
      .clk       (clk),
      .rst_n     (rst_n),
      .entry_wr  (entry_wr_bus.tables),
      .commit_bus(commit_bus.tables)
  );

endmodule
