// Assertions on ss_salvo_tables: writes, validity and the atomic commit of
// the shadow table into the active table. Bound to ss_salvo_tables.
module ss_salvo_tables_checker
  import snap_select_pkg::*;
#(
    parameter int unsigned N_OUTPUTS  = 16,
    parameter int unsigned AXI_DATA_W = 32
) (
    input logic                                                      clk,
    input logic                                                      rst_n,
    input logic                                                      invalidate,
    input logic                                                      wr_en,
    input logic   [clog2_min1(beats_for(N_OUTPUTS, AXI_DATA_W))-1:0] wr_beat,
    input entry_t [                     AXI_DATA_W/SALVO_BYTE_W-1:0] wr_entry,
    input logic                                                      validate,
    input logic                                                      commit,
    input logic                                                      shadow_valid,
    input entry_t [                                   N_OUTPUTS-1:0] shadow_entry,
    input entry_t [                                   N_OUTPUTS-1:0] active_entry
);

  localparam int unsigned BYTES_PER_BEAT = AXI_DATA_W / SALVO_BYTE_W;
  localparam int unsigned BEATS = beats_for(N_OUTPUTS, AXI_DATA_W);
  localparam int unsigned BEAT_IDX_W = clog2_min1(BEATS);
  localparam logic [BEAT_IDX_W-1:0] LAST_BEAT = BEAT_IDX_W'(BEATS - 1);

  // verilog_format: off
  // The active table moves only as a whole, on a commit, to the shadow of that edge.
  a_active_only_on_commit: assert property (@(posedge clk) disable iff (!rst_n)
      !commit |=> $stable(active_entry))
    else $error("active table changed without a commit");

  a_active_equals_shadow: assert property (@(posedge clk) disable iff (!rst_n)
      commit |=> active_entry == $past(shadow_entry))
    else $error("active table differs from the shadow it was committed from");

  a_shadow_valid_rises_on_validate: assert property (@(posedge clk) disable iff (!rst_n)
      !shadow_valid && !validate |=> !shadow_valid)
    else $error("shadow_valid rose without validate");

  a_shadow_valid_falls_on_invalidate: assert property (@(posedge clk) disable iff (!rst_n)
      shadow_valid && !invalidate |=> shadow_valid)
    else $error("shadow_valid fell without invalidate");

  a_shadow_valid_set: assert property (@(posedge clk) disable iff (!rst_n)
      validate && !invalidate |=> shadow_valid)
    else $error("validate did not set shadow_valid");

  a_shadow_valid_cleared: assert property (@(posedge clk) disable iff (!rst_n)
      invalidate |=> !shadow_valid)
    else $error("invalidate did not clear shadow_valid");

  a_shadow_only_on_write: assert property (@(posedge clk) disable iff (!rst_n)
      !wr_en |=> $stable(shadow_entry))
    else $error("shadow table changed without wr_en");

  // A fetch starts only after the pending take has been applied, so it never
  // writes the shadow that a commit is copying.
  a_no_write_at_commit: assert property (@(posedge clk) disable iff (!rst_n)
      commit |-> !wr_en && !invalidate && !validate)
    else $error("shadow written or its validity changed at a commit");

  a_validate_with_last_write: assert property (@(posedge clk) disable iff (!rst_n)
      validate |-> wr_en && wr_beat == LAST_BEAT)
    else $error("validate without the write of the last beat");

  a_invalidate_alone: assert property (@(posedge clk) disable iff (!rst_n)
      invalidate |-> !validate && !wr_en)
    else $error("invalidate together with a write or validate");

  a_beat_in_range: assert property (@(posedge clk) disable iff (!rst_n)
      wr_en |-> 32'(wr_beat) < BEATS)
    else $error("wr_beat %0d beyond the last beat %0d", wr_beat, BEATS - 1);

  a_commit_known: assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown(commit))
    else $error("commit unknown out of reset");
  // verilog_format: on

  // Each entry follows the lane of its own beat and no other.
  for (genvar output_idx = 0; output_idx < N_OUTPUTS; output_idx++) begin : gen_entry
    localparam logic [BEAT_IDX_W-1:0] ENTRY_BEAT = BEAT_IDX_W'(output_idx / BYTES_PER_BEAT);
    localparam int unsigned ENTRY_LANE = output_idx % BYTES_PER_BEAT;

    // verilog_format: off
    a_entry_written: assert property (@(posedge clk) disable iff (!rst_n)
        wr_en && wr_beat == ENTRY_BEAT |=> shadow_entry[output_idx] == $past(wr_entry[ENTRY_LANE]))
      else $error("shadow entry %0d not written from lane %0d", output_idx, ENTRY_LANE);

    a_entry_kept: assert property (@(posedge clk) disable iff (!rst_n)
        !(wr_en && wr_beat == ENTRY_BEAT) |=> $stable(shadow_entry[output_idx]))
      else $error("shadow entry %0d changed by a write to another beat", output_idx);
    // verilog_format: on
  end

endmodule

bind ss_salvo_tables ss_salvo_tables_checker #(
    .N_OUTPUTS (N_OUTPUTS),
    .AXI_DATA_W(AXI_DATA_W)
) u_ss_salvo_tables_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .invalidate  (entry_wr.invalidate),
    .wr_en       (entry_wr.wr_en),
    .wr_beat     (entry_wr.wr_beat),
    .wr_entry    (entry_wr.wr_entry),
    .validate    (entry_wr.validate),
    .commit      (commit_bus.commit),
    .shadow_valid(commit_bus.shadow_valid),
    .shadow_entry(commit_bus.shadow_entry),
    .active_entry(commit_bus.active_entry)
);
