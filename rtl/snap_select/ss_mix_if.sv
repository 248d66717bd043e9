// Crossfade control to the mix bank: per output, the target slot's code and
// the two other slots' codes and weights, lower slot number first.
interface ss_mix_if #(
    parameter int unsigned N_OUTPUTS = 16,
    parameter int unsigned XFADE_LEN = 64
);
  import snap_select_pkg::*;

  localparam int unsigned WEIGHT_W = clog2_min1(XFADE_LEN);

  entry_t [N_OUTPUTS-1:0]                                  code_target;
  entry_t [N_OUTPUTS-1:0][N_OTHER_SLOTS-1:0]               code_other;
  logic   [N_OUTPUTS-1:0][N_OTHER_SLOTS-1:0][WEIGHT_W-1:0] weight_other;

  modport xfade(output code_target, output code_other, output weight_other);
  modport mix(input code_target, input code_other, input weight_other);
endinterface
