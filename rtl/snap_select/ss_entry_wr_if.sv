// Salvo fetch to salvo tables: shadow invalidation, per-beat entry writes and
// the validation of an accepted salvo.
interface ss_entry_wr_if #(
    parameter int unsigned N_OUTPUTS  = 16,
    parameter int unsigned AXI_DATA_W = 32
);
  import snap_select_pkg::*;

  localparam int unsigned BYTES_PER_BEAT = AXI_DATA_W / SALVO_BYTE_W;
  localparam int unsigned BEATS = beats_for(N_OUTPUTS, AXI_DATA_W);
  localparam int unsigned BEAT_IDX_W = clog2_min1(BEATS);

  logic                        invalidate;
  logic                        wr_en;
  logic   [    BEAT_IDX_W-1:0] wr_beat;
  entry_t [BYTES_PER_BEAT-1:0] wr_entry;
  logic                        validate;

  modport fetch(output invalidate, output wr_en, output wr_beat, output wr_entry, output validate);
  modport tables(input invalidate, input wr_en, input wr_beat, input wr_entry, input validate);
endinterface
