// Take control, salvo tables and crossfade control: the commit of the shadow
// into the active table at a tick edge, and the two tables read out.
interface ss_commit_if #(
    parameter int unsigned N_OUTPUTS = 16
);
  import snap_select_pkg::*;

  logic                   commit;  // this tick edge applies the pending take
  logic                   pending;  // a take is pending: commit = sample_tick && pending
  logic                   shadow_valid;
  entry_t [N_OUTPUTS-1:0] shadow_entry;
  entry_t [N_OUTPUTS-1:0] active_entry;

  modport ctrl(output commit, output pending, input shadow_valid);
  modport tables(input commit, output shadow_valid, output shadow_entry, output active_entry);
  modport xfade(input commit, input pending, input shadow_entry, input active_entry);
endinterface
