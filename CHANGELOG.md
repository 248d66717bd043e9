# Changelog

## Unreleased

- `wclk_lock`: at GLITCH_LEN 1 and LOSS_COUNT 1, an edge rejected two clocks after an accepted
  edge or the lock edge whose update changed W lost the lock before the flywheel had loaded the
  settled window close, so the first HOLDOVER fire came at A_int plus the previous W: late
  where the update lowered W, early where it raised it. The countdown now tracks the window bound
  through the third cycle after a re-phase whatever the state. The top checker asserts the
  first fire after every reference at its A_int + W; the model defines an edge within three
  clocks of a reference; the close tests compare the whole run with the model, take updates
  that lower, keep and raise W, and run two new sets with GLITCH_LEN 1 and LOSS_COUNT 1.
- Documents: `tdm_port`'s count of extra reads of the last frame before the BCLK-loss silence
  frame, per frame rate.
- `make pnr`: the report times setup and hold at both corners (WC and BC) and fails on any
  negative WNS or TNS, and on a check with no path timed; before, it failed only on setup at
  WC and hold at BC. Every layout was made again and meets all four.
- `wclk_lock` checkers: the window's lower bound is no longer asserted for an average below W
  that was never seeded (random initial state could fire it on a legal design); a lock-edge
  tick after a tick made at an accepted edge or the lock edge is bounded by A_int + W, not
  P_int + 1. Tests of both cases: `test_wclk_unloaded.py`, `test_wclk_relock.py`.
- Documents: the BCLK-loss silence of `tdm_port` timed from the last BCLK edge; the fetch
  time against a memory that streams from the AR handshake; `err_glitch` at the enabling and
  disabling edges; `wclk_lock`'s loss times at LOSS_COUNT 2.

## 1.0 (2026-12-19)

First release. `snap_select` is feature complete; `tdm_port` and `wclk_lock` come with it,
each usable alone. The README's status gives every figure with the make target that measured
it, and its known-issues list what is not done or not met.

### snap_select

- A bank of `N_OUTPUTS` (1 to 32) PCM source selectors over `N_INPUTS` (2 to 8) inputs of
  `SAMPLE_W` (16 to 32) bits: per output a select, mute and saturating polarity invert, and a
  linear crossfade over `XFADE_LEN` (1 to 256, a power of two) samples on every change, with
  three slots per output (reversal, eviction of the lightest slot), or a clean cut on sample
  n+1 where `xfade_bypass` says so.
- Settings arrive as salvos (one byte per output) read by an AXI4 read master (32- or 64-bit
  data, 16- to 64-bit addresses, 1- to 8-bit IDs, bursts split at 4 KB boundaries) into a shadow
  table; a take copies the whole shadow into the active table on one sample tick, so every
  output switches on the same sample. A rejected salvo says why (`salvo_err_cause`) and where
  (`salvo_err_output`), the first error in time.
- Two clocks from the tick cycle to `out_pcm` on every output, crossfades included.
- Crossfade control is one ramp engine shared by all outputs, settled `N_OUTPUTS` + 2 clocks
  after the tick.
- Verification: unit and top-level cocotb tests against a model written from the
  specification (`make test`), bound checkers on every unit, SymbiYosys proofs of take control,
  the fetch unit's AXI master rules and crossfade control's invariants (`make formal`),
  gate-level simulation of the synthesized netlist (`make gls`), line, branch, toggle and
  functional coverage (`make coverage`), 30 deliberate test bugs all killed (`make mutants`).
- Implementation: synthesis and static timing at the slow corner (`make synth`) and layout
  on ASAP7 at 300 MHz (`make pnr`): at the defaults 72,952 cells on 21,534 um² at 40 %
  utilization, +1395.1 ps of setup slack at WC and +28.8 ps of hold slack at BC after
  detailed route, no DRC or antenna violation; the routed netlist runs the gate-level
  simulation (`make gls`).

### tdm_port

- `tdm_rx` and `tdm_tx`: a TDM serial audio port, slave to the system's BCLK and FSYNC, in
  I2S, left-justified, DSP A and B and TDM formats of 1 to 32 slots of 16, 24 or 32 bits,
  chosen at run time; sync-error and BCLK-loss handling, a transmit holding register with
  underrun and overrun, per-slot output enables.
- Tests against a model of the serial format, unit tests of the front end and the framer, the
  synchronizer's capture window swept with a testbench model, bound checkers, proofs, coverage,
  16 deliberate test bugs all killed, layout of both tops.

### wclk_lock

- A word-clock lock detector that generates `sample_tick`: free run, acquire, lock and
  holdover, the period measured and averaged with fraction bits, the standard rate detected.
- Tests against a model, bound checkers, proofs, coverage, 16 deliberate test bugs all
  killed, layout.

### Build and checks

- `make lint`, `make test` and `make elab` run in CI (`bash .ci/run`); `make elab` fails on
  latches, loops, undriven, multiply driven and tristate nets and asynchronous resets, each
  check shown to fire on a deliberately faulty design.
