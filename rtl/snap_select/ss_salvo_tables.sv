// snap-select salvo tables: the shadow table written beat by beat by the
// fetch, its valid flag, and the active table, loaded from the whole shadow at
// once on a commit.
module ss_salvo_tables
  import snap_select_pkg::*;
#(
    parameter int unsigned N_OUTPUTS  = 16,
    parameter int unsigned AXI_DATA_W = 32
) (
    input logic                 clk,
    input logic                 rst_n,
          ss_entry_wr_if.tables entry_wr,
          ss_commit_if.tables   commit_bus
);

  localparam int unsigned BYTES_PER_BEAT = AXI_DATA_W / SALVO_BYTE_W;
  localparam int unsigned BEATS = beats_for(N_OUTPUTS, AXI_DATA_W);
  localparam int unsigned BEAT_IDX_W = clog2_min1(BEATS);

  entry_t [N_OUTPUTS-1:0] shadow_table;
  entry_t [N_OUTPUTS-1:0] active_table;
  logic                   shadow_valid;

  // Output o sits in lane o mod BPB of beat o / BPB; lanes of the last beat
  // beyond N_OUTPUTS have no entry and are dropped.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_table <= '{default: ENTRY_MUTED};
    end else if (entry_wr.wr_en) begin
      for (int unsigned output_idx = 0; output_idx < N_OUTPUTS; output_idx++) begin
        if (entry_wr.wr_beat == BEAT_IDX_W'(output_idx / BYTES_PER_BEAT)) begin
          shadow_table[output_idx] <= entry_wr.wr_entry[output_idx%BYTES_PER_BEAT];
        end
      end
    end
  end

  // A fetch start and a salvo validation never share a clock; should they,
  // the shadow stays invalid rather than claim a salvo it may not hold.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid <= 1'b0;
    end else if (entry_wr.invalidate) begin
      shadow_valid <= 1'b0;
    end else if (entry_wr.validate) begin
      shadow_valid <= 1'b1;
    end
  end

  // Every output takes its new entry on the same tick edge.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_table <= '{default: ENTRY_MUTED};
    end else if (commit_bus.commit) begin
      active_table <= shadow_table;
    end
  end

  assign commit_bus.shadow_valid = shadow_valid;
  assign commit_bus.shadow_entry = shadow_table;
  assign commit_bus.active_entry = active_table;

endmodule
