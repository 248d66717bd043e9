# snap-select

SystemVerilog IP for digital audio consoles and routers, on one 300 MHz clock, for ASAP7.
Three blocks, each usable alone, with its own file list, specification, checkers and tests:

| block | tops | what it is | specification |
|---|---|---|---|
| `snap_select` | `snap_select` | a bank of `N_OUTPUTS` PCM source selectors: each output takes one of `N_INPUTS` inputs, can be muted or polarity-inverted (saturating), and crossfades linearly over `XFADE_LEN` samples on every change, or cuts cleanly where `xfade_bypass` says so. Settings arrive as salvos (one byte per output) read by an AXI4 read master into a shadow table; a take copies the whole shadow into the active table on one sample tick, so every output switches on the same sample. Two clocks from the tick cycle to `out_pcm` on every output. | [spec](doc/snap_select_spec.rst), [integration guide](doc/snap_select_integration.rst) |
| `tdm_port` | `tdm_rx`, `tdm_tx` | a TDM serial audio port, slave to the system's BCLK and FSYNC, sampled in `clk`: I2S, left-justified, DSP A and B and TDM of up to 32 slots of 16, 24 or 32 bits, chosen at run time; whole-frame `rx_pcm` updates, sync-error and BCLK-loss handling; transmit holding register, underrun and overrun, per-slot output enable | [spec](doc/tdm_port_spec.rst) |
| `wclk_lock` | `wclk_lock` | a word-clock lock detector that generates `sample_tick`: free run, acquire, lock and holdover, the period measured and averaged with fraction bits, the standard rate detected, ticks that never stop while enabled | [spec](doc/wclk_lock_spec.rst) |

The audio streams between blocks share one format (a packed vector, channel c at
`[c*SAMPLE_W +: SAMPLE_W]`, with a one-clock strobe), so `tdm_rx` can drive `snap_select`'s
`in_pcm` and `sample_tick`, `snap_select`'s `out_pcm` and `out_tick` can drive `tdm_tx`, and
`wclk_lock` can give the `sample_tick`. Each specification's integration section says how.

## Layout

| path | contents |
|---|---|
| `rtl/<block>/` | RTL (`<block>.f`), bound assertion checkers (`<block>_checkers.f`), Verilator waivers (`<block>_waivers.vlt`) |
| `rtl/common/` | the two-flop synchronizer wrapper that `tdm_port` and `wclk_lock` share |
| `tb/<block>/` | cocotb tests, the block's Python reference model, drivers and monitors, test wrappers |
| `tb/common/` | the simulation runner every test goes through (assertions on, random initial state); the runners of `make formal`, `make coverage` (with its report module) and `make mutants` (with its candidate-line lister), for every block; the test of the elab check |
| `tb/<block>/formal/`, `tb/<block>/coverage_waivers.txt`, `tb/<block>/models/` | a block's SymbiYosys proofs, its coverage waivers (each point with its reason), testbench models of RTL modules that a test builds in place of the RTL one |
| `tb/snap_select/gls/` | the gate-level simulation (`make gls`) |
| `tests/cases/` | test inputs written by this project: the specification's worked crossfade examples, one table of deliberate test bugs per block for `make mutants`, deliberately faulty designs for the elab check (`tests/cases/elab/`) |
| `tests/fixtures/` | files taken from elsewhere; there are none, so the folder is absent |
| `flow/` | ASAP7 flow settings, layout settings and timing constraints per block (`flow/<block>/`), the `make synth` and `make pnr` scripts, the elab check (`flow/elab_check.sh`) |
| `doc/` | specifications and the integration guide (reStructuredText) |

## Build and test

Tools: Verilator 5.052, slang, Yosys with `read_slang`, Verible, Python 3.11, ccache (optional,
speeds up test builds); for `synth` the OpenROAD flow scripts at `$FLOW_HOME` with the ASAP7
platform and OpenSTA; for `formal` SymbiYosys with yices and ABC; for `gls` Icarus Verilog 13.
Python packages are pinned in `requirements.txt` (`make setup` installs them): cocotb 2.1.0,
cocotbext-axi 0.1.28 (its `AxiRam` is the memory of `snap_select`'s top-level tests), NumPy,
pytest and pytest-xdist.

| command | what it does |
|---|---|
| `make setup` | installs the pinned Python packages |
| `make lint` | Verilator `-Wall` and slang (`-Werror`) on every top with its checkers at the defaults and each end of every parameter range, both on each test wrapper at its own parameter sets (its defaults, the ends of its ranges and the sets its tests build) and on each testbench model, Verible's format check on every SystemVerilog file |
| `make test` | **the test command**: every unit and top-level cocotb test of every block on Verilator, with assertions on and random initial state, in parallel (`JOBS=auto`); JUnit results in `build/test-results.xml` |
| `make elab` | Yosys reads every top through slang at the same parameter sets (`flow/elab_check.sh`) and fails on any latch, combinational loop, undriven net (read or not), multiply driven or tristate net, or asynchronous set, reset or load; `make test` runs the check on a deliberately faulty design of each kind (`tb/common/test_elab_check.py`) |
| `make synth` | synthesis for ASAP7 and static timing at the slow corner of every top at two parameter sets (`SYNTH_RUNS=...` picks some); not part of CI |
| `make pnr` | layout with the OpenROAD flow scripts on ASAP7 (synthesis through detailed route, setup repaired at WC and hold at BC), checked by `flow/pnr_report.tcl`, which fails on negative setup or hold WNS or TNS at either corner; `snap_select`'s defaults unless `PNR_RUNS=...` names runs of any block; not part of CI |
| `make formal` | SymbiYosys proofs of every block's `tb/<block>/formal/` folder: `snap_select`'s take control, fetch unit and crossfade control, `tdm_rx`'s and `tdm_tx`'s output and framing rules, `wclk_lock`'s state, status and error rules and its free-run tick timing; not part of CI |
| `make gls` | `snap_select`'s synthesized netlist at the defaults in Icarus with the ASAP7 cell models, from unknown values, against the model; not part of CI |
| `make coverage` | each block's whole suite with Verilator's line, branch and toggle coverage, merged per block, a report per unit with every point not hit (target 95 % of line and branch points per unit, waivers with reasons in `tb/<block>/coverage_waivers.txt`), and the cover bins of `rtl/snap_select/snap_select_cover.sv`; `BLOCKS=...` picks blocks; not part of CI |
| `make mutants` | the deliberate test bugs of `tests/cases/<block>_mutants.tsv` (30 for `snap_select`, 16 each for `tdm_port` and `wclk_lock`), each located by its text, applied to a copy of the RTL and run against its test; `MUTANT_BLOCKS=...` picks blocks, `MUTANT_CHECK=1` only checks that every row applies; not part of CI |

CI runs `bash .ci/run`: it installs what it needs (Debian packages `make`, `g++`, `ccache` if
missing; the pinned Python packages), runs `make lint`, `make elab` and `make test`, and ends
with a line `N passed, N failed`. A run of `bash .ci/run` on a clean clone of main with an
empty `HOME` took 13 min 18 s on an otherwise idle 8-core machine (563 passed, 0 failed: 561
tests and the lint and elab checks), above the ten minutes it aims at (see the known issues);
the tests take 4,709 s of worker time, 2,209 s of it in `test_snap_select.py`; on fewer cores
it takes longer.

## Status

What works on main today.

### snap_select

- Every unit of the specification's block diagram, wired in `snap_select` with flat ports and
  interfaces between the units; bound checkers on every unit but `ss_mix_bank` (its channels
  and `out_tick` are checked by the channel and top checkers) and on the top.
- Two clocks from the tick cycle to `out_pcm` on every output, mid-crossfade included, and
  every changed output moving on the same sample, bypassed (cut) and ramped outputs alike:
  compared on every cycle with the model by the top-level scoreboard (`make test`).
- Crossfade control is one ramp engine shared by all outputs: after each tick edge it steps one
  output per clock, and the mix bus is settled `N_OUTPUTS` + 2 clocks after the tick edge
  (34 clocks at `N_OUTPUTS` = 32, against the 64-clock minimum tick spacing); measured by
  `make test` (`test_ss_xfade_ctrl.py`, case `xfade_settle_time`) and asserted by its checker.
- Every rejected salvo says why and where (`salvo_err_cause`, `salvo_err_output`, the first
  error in time): every cause on first, middle and last beats, two errors in one salvo, both
  bus widths and 4 KB splits, against the model (`make test`: `test_ss_salvo_fetch.py`,
  `test_snap_select_salvo.py`, case `rejection_causes`).
- Every row of the take and fetch ordering table at the top level, "fetch while `fetch_busy`"
  included (ignored: no AXI read, its address never used), and two instances cascaded under
  the integration guide's rule (`test_snap_select_cascade.py`).
- Fetch time of a 16-output salvo on a 32-bit bus against cocotbext-axi's AxiRam: four beats in
  one burst; `fetch_done` is raised by the 7th clock edge after the edge that samples `fetch`
  (target: 20 clocks or fewer). Measured and asserted by `make test` (`test_ss_salvo_fetch.py`,
  and at the top level `test_snap_select.py`, case `fetch_time_and_burst`).
- Timing at 300 MHz, measured by `make synth` (ORFS synthesis with the slang frontend,
  hierarchical, ASAP7 slow corner WC, 3333 ps clock, 667 ps input and output delays, OpenSTA on
  the synthesized netlist before placement, so without wires):

  | | defaults | SAMPLE_W = 32, XFADE_LEN = 256 |
  |---|---|---|
  | worst setup slack | +1614.2 ps | +1396.8 ps |
  | stage A (`in_pcm` pins to R1) | +1614.2 ps | +1396.8 ps |
  | stage B (R1 to the out register) | +2173.7 ps | +1945.7 ps |
  | out register to `out_pcm` | +2567.0 ps | +2566.1 ps |
  | crossfade control, register to register | +2274.2 ps | +2120.5 ps |
  | cells, block | 75,573 | 111,099 |
  | cells, crossfade control (flip-flops) | 7,540 (931) | 9,242 |
  | cells, one mix channel | 4,155 | 6,269 |
  | cells, fetch unit | 783 | 783 |
  | area (Yosys statistics) | 8,640 um² | 12,583 um² |

  The worst path of both sets runs from an `in_pcm` pin through the slot selection into an R1
  difference register. Crossfade control had 24,568 cells (1,633 flip-flops) at the defaults
  with a ramp circuit per output; the shared engine has 7,540, 30.7 % of that (the aim was a
  third), and the block went from 94,759 cells to 75,573.
- Layout (`make pnr`, the OpenROAD flow scripts on ASAP7: floorplan to detailed route, setup
  repaired at WC and hold at BC, both timed at both corners, 3333 ps, the constraints of
  `make synth` with input and output delays at 20 % of the period) at the defaults, the
  release's parameter set, and at two small sets:

  | `make pnr` run | `snap_select_default` (the defaults) | `snap_select_two`: N_OUTPUTS 2 | `snap_select_small`: N_OUTPUTS 2, N_INPUTS 2, SAMPLE_W 16, XFADE_LEN 4 |
  |---|---|---|---|
  | cells after layout (flip-flops) | 72,952 (2,966) | 11,156 (554) | 4,797 (398) |
  | setup WNS / TNS at WC | +1395.1 ps / 0 | +1490.8 ps / 0 | +1905.2 ps / 0 |
  | setup WNS / TNS at BC | +2068.4 ps / 0 | +2146.1 ps / 0 | +2325.3 ps / 0 |
  | hold WNS / TNS at WC | +65.2 ps / 0 | +78.8 ps / 0 | +75.4 ps / 0 |
  | hold WNS / TNS at BC | +28.8 ps / 0 | +38.0 ps / 0 | +39.2 ps / 0 |
  | core area, utilization | 21,534 um² (146.9 x 146.6 um), 40 % | 3,292 um², 41 % | 1,474 um², 41 % |
  | DRC and antenna violations after detailed route | 0 and 0 | 0 and 0 | 0 and 0 |
  | clock skew (setup / hold) | 38.8 / 43.7 ps | 16.2 / 25.5 ps | 23.4 / 33.4 ps |
  | power, the flow's default activity (WC / BC) | 2.80 / 4.26 mW | 0.432 / 0.662 mW | 0.258 / 0.398 mW |
  | `sample_tick` buffer tree: depth, buffers and inverters, pins driven | 7, 74, 2,877 (2,287 flip-flop enables and data pins) | 3, 10, 375 | 4 |
  | worst setup slack through the pins `sample_tick` drives | +2048.1 ps | +2327.2 ps | +2284 ps |
  | peak memory (detailed route), wall time | 20.3 GB, 5,140 s (1 h 26 min; 5 threads) | 4.05 GB, 1,066 s (3 threads) | 5.25 GB, 631 s (3 threads) |

  The worst setup path of the defaults runs from an `in_pcm` pin (667 ps of input delay)
  through the slot selection into an R1 difference register of a mix channel, as in synthesis
  (+1614.2 ps there, before wires). Detailed route went from 17,484 violations after its first
  pass to 0 after its seventh. The layout ran on a 24 GB, 8-core machine, its first 50 minutes
  beside the layouts of `wclk_lock`, `tdm_port` and `snap_select_small` (3 threads, one after
  another), and `snap_select_two` after it; its 20.3 GB peak
  is the detailed router's resident memory.

- `make formal` (SymbiYosys, 30 proofs of every block, about three minutes; 19 of them
  `snap_select`'s, about a minute): take control's ordering properties and
  the fetch unit's AXI master rules against an unconstrained slave pass by k-induction (k = 20
  and 8); crossfade control's invariants (weights sum to L, non-target weights below L, ramp
  step in range, the ramp formula, the target code equal to the active entry at ticks spaced
  by at least `N_OUTPUTS` + 3 clocks) pass unbounded with ABC's PDR at `N_OUTPUTS` 1 and 2 and
  XFADE_LEN 1, 4 and 8; four cover runs reach their covers.
- `make gls` (about 6 minutes with synthesis): the synthesized netlist at the defaults runs in
  Icarus from unknown values, and so does the routed one of the defaults' layout
  (`GLS_NETLIST=<PNR_WORK_HOME>/results/asap7/snap_select/snap_select_default/6_final.v make gls`:
  passed, 16 s of Icarus build and 218 s of simulation); every output is known after one clock of reset and stays known;
  a fetch, three takes with ramps, evictions and cuts, a rejected salvo and an unaligned fetch
  match the model on every cycle, through the top-level environment. The bound checkers do not
  run there (see the known issues).
- `make coverage BLOCKS=snap_select` (24 minutes from nothing on 3 workers, measured beside a CI
  run): every unit of `snap_select` at
  100 % of its line and branch points (the package at 3 of 5 lines and 1 of 2 branches, the
  other three points waived in `tb/snap_select/coverage_waivers.txt`: two functions evaluated
  only at elaboration, and an arm of `sat_neg` that Verilator counts after its `return`);
  toggle coverage 94.9 % in all (the fetch unit 72.0 %, mostly outputs the specification ties to
  constants; no target). All 53 cover bins of the test plan are hit: every row of the ordering
  table, every rejection cause on the first, a middle and the last beat, takes at ramp steps 1,
  L/2 and L-1, eviction, reversal, mute and unmute fades, invert of the most negative sample, a
  4 KB split, reset mid-fetch and with a take held, bypassed and ramped outputs in one take.
- `make mutants MUTANT_BLOCKS=snap_select` (about 8 minutes, three at once): 30 one-line faults
  on lines drawn once with `shuf` across every unit (15 in control logic, 15 in the datapath),
  each located by its text, applied to a copy of the RTL and run against the test the table
  names: 30 killed (20 by a bound checker, 10 by a test's own check), no survivor, none waived.
  The table says these are deliberate test bugs.

### tdm_port

- `tdm_rx` and `tdm_tx` with the front end, framer, deframer and serializer of the
  specification, their bound checkers, and tests against a model of the serial format with a
  clock master of the testbench's own (BCLK from clk/12 to clk/100, random phase, jitter): every
  format of the specification, every slot width against `SAMPLE_W` 16, 24 and 32, 1 to 32
  slots, sync errors, BCLK loss and restart, enable and reset mid-frame, underrun, overrun,
  slot masks, a transmitter looped into a receiver, random traffic (`make test`).
- Timing at 300 MHz (`make synth`, same settings as above, flat):

  | | `tdm_rx` defaults | `tdm_rx` N_CH 32, SAMPLE_W 32 | `tdm_tx` defaults | `tdm_tx` N_CH 32, SAMPLE_W 32 |
  |---|---|---|---|---|
  | worst setup slack | +2374.4 ps | +2339.1 ps | +2369.1 ps | +2341.5 ps |
  | cells | 1,884 | 7,674 | 2,298 | 10,310 |
  | area | 307 um² | 1,306 um² | 352 um² | 1,544 um² |

- `make formal`: at `N_CH` 1, 2 and 3 (`SAMPLE_W` 16), with BCLK, FSYNC and SDIN unconstrained,
  unbounded by ABC's PDR: `tdm_rx`'s status pulses one clock wide, outputs 0 in reset and after
  disable, `rx_pcm` changing only with `rx_frame` or to 0 after a stop or reset, channels beyond
  the slot count 0, the silence frame at a BCLK loss, `rx_valid` rising with exactly the second
  complete frame and falling only as the specification says, the captured format stable and
  legal, the framer's position, state and counters in range; `tdm_tx`'s status pulses,
  `sdout_en` only in the enabled slots of the mask captured at enable, `sdout` low while
  `sdout_en` is, both changing only after a launching edge (or to 0 at loss, stop, reset),
  underrun and overrun exactly as the holding-register table says; one cover run per top
  (depth 48 and 40) reaches complete frames, sync errors, underrun and overrun.
- `make coverage BLOCKS=tdm_port` (about 3 minutes on 2 workers): every unit at 100 % of its
  line and branch points but the waived ones (`tb/tdm_port/coverage_waivers.txt`: the package's
  elaboration-only function and three `case` arms that Verilator counts after their `return`,
  and the framer's unreachable `default` arm); toggle coverage 99.9 %.
- `make mutants MUTANT_BLOCKS=tdm_port` (about 5 minutes, two at once): 16 deliberate test bugs
  drawn with `shuf` over every unit (8 control, 8 datapath), 16 killed (12 by a bound checker, 4
  by a test's own check), none waived.
- Layout of each top at its defaults (`make pnr PNR_RUNS="tdm_rx_default tdm_tx_default"`,
  ASAP7, setup repaired at WC and hold at BC, both timed at both corners, 3333 ps, the same
  constraints as `make synth`, three threads, beside the layout of `snap_select`'s defaults):

  | `make pnr` run | `tdm_rx_default` | `tdm_tx_default` |
  |---|---|---|
  | cells after layout (flip-flops) | 2,012 (464) | 2,374 (440) |
  | setup WNS / TNS at WC | +2244.1 ps / 0 | +2039.4 ps / 0 |
  | setup WNS / TNS at BC | +2483.6 ps / 0 | +2343.0 ps / 0 |
  | hold WNS / TNS at WC | +88.2 ps / 0 | +92.8 ps / 0 |
  | hold WNS / TNS at BC | +44.7 ps / 0 | +49.3 ps / 0 |
  | core area, utilization | 761 um², 43 % | 871 um², 42 % |
  | DRC and antenna violations after detailed route | 0 and 0 | 0 and 0 |
  | clock skew (setup / hold) | 17.7 / 30.4 ps | 19.8 / 32.6 ps |
  | power, the flow's default activity (WC / BC) | 0.237 / 0.370 mW | 0.317 / 0.503 mW |
  | widest net of the BCLK edge detector: buffer tree depth, loads, worst slack through them | 2, 195 pins, +2244.1 ps | 2, 386 pins, +2073.6 ps |
  | peak memory, wall time | 1.82 GB, 646 s | 2.13 GB, 661 s |

  The report names the net it traced: in `tdm_rx` the combined clear and load enable of
  `rx_pcm`, in `tdm_tx` the frame-start strobe that loads the holding and frame registers.

### wclk_lock

- The top with input conditioning, period measurement, the lock state machine, the tick
  generator and the rate classifier, their bound checkers, and tests against a model of the
  specification (`make test`): every standard rate with a ppm offset and jitter, lock time,
  glitches, missing edges, dropouts into holdover and back, a 48 to 44.1 kHz step, clocks out
  of range, enable and reset in every state, a run of over 1,000 periods, a lock edge that
  falls on a flywheel tick with a word clock below half the free-run rate, a spurious edge just
  after an accepted edge or the lock edge in LOCKED (the close stays at the settled
  A_int + W, and so does the first HOLDOVER fire where that edge loses the lock), a loss, a
  re-acquisition and a lock edge within one flywheel interval, and a start from unreset
  average, flywheel and window registers deposited at extreme values (an average below 2
  clocks among them).
- Timing at 300 MHz (`make synth`, flat): defaults +2157.2 ps, 1,845 cells, 253 um²; at
  CLK_FREQ_HZ 600 MHz, NOMINAL_RATE_HZ 192 kHz, PERIOD_W 24, TOLERANCE 127 (the widest
  datapath) +2064.7 ps, 3,684 cells, 477 um². The worst path runs from `enable` into
  `since_tick` at the defaults and into the flywheel's countdown at the wide set. Before the
  countdown's tracking was tied to the re-phase (one flip-flop more) the same runs gave
  1,811 and 3,311 cells: synthesis maps the countdown's next-value logic differently.
- `make formal`: at 50 MHz against 192 kHz (PERIOD_W 16) with any word clock, enable and reset,
  by k-induction (k = 4) at two sets of counts: no tick while OFF, after reset or after disable,
  only the state table's transitions (ACQUIRE back to its origin only), `locked` and `holdover`
  agreeing with `lock_state`, period and rate 0 unless reported, the four error pulses one clock
  wide and only in the states the specification names; with no word clock, the free-run tick
  timing (one clock wide, at least 64 clocks apart, the first tick `NOM_INT` clocks after enable,
  no gap above the bound). The tick timing with a word clock is not proved (see the known issues).
- `make coverage BLOCKS=wclk_lock` (the suite in 3 min 42 s on 6 workers): every unit at 100 %
  of its line and branch points but the waived ones (`tb/wclk_lock/coverage_waivers.txt`: 13
  points of package functions evaluated only at elaboration, the state machine's unreachable
  `default` arm); toggle coverage 99.0 %.
- `make mutants MUTANT_BLOCKS=wclk_lock` (about 3.5 minutes, two at once): 16 deliberate test
  bugs over every unit (8 control, 8 datapath), 16 killed, all by a bound checker; one first
  survived (a glitch pulse's clear lost) and is killed by the glitch-burst test added for it.
- Layout at the defaults (`make pnr PNR_RUNS=wclk_lock_default`, same settings as `tdm_port`,
  three threads, on a machine running other builds beside it): 1,780 cells (233 flip-flops),
  setup WNS +2029.6 ps at WC and +2394.2 ps at BC, hold WNS +76.7 ps at WC and +37.5 ps at BC,
  TNS 0 in all four, 622 um² of core at 41 %, 0 DRC and 0 antenna violations after
  detailed route, clock skew 13.2 / 21.6 ps (setup / hold), 0.161 / 0.253 mW (WC / BC, the
  flow's default activity), `sample_tick` from its register to the port through one buffer
  with +2413.3 ps; 1.88 GB peak memory, 662 s. The worst setup path at WC runs from `enable`
  into `since_tick`.

### Which tests run at which parameter set

Parameters not named keep their defaults.

snap_select (defaults: `N_INPUTS` 8, `N_OUTPUTS` 16, `SAMPLE_W` 24, `XFADE_LEN` 64,
`AXI_DATA_W` 32, `AXI_ADDR_W` 32, `AXI_ID_W` 1):

| test file | unit | parameter sets |
|---|---|---|
| `test_ss_model.py` | reference model | the specification's worked examples and arithmetic rules, bypass cuts, salvo parsing, burst plans, fetch rejections with their causes and output indices, every row of the ordering table |
| `test_ss_salvo_fetch.py` | ss_salvo_fetch | defaults; N_OUTPUTS 1; N_OUTPUTS 1 on 64 bits; N_OUTPUTS 32 on 64 bits; N_INPUTS 2; N_INPUTS 5, N_OUTPUTS 13, 64 bits, AXI_ADDR_W 16, AXI_ID_W 4 |
| `test_ss_salvo_tables.py` | ss_salvo_tables | defaults; N_OUTPUTS 1; N_OUTPUTS 32 on 64 bits; N_OUTPUTS 13 on 64 bits; N_OUTPUTS 5 |
| `test_ss_take_ctrl.py` | ss_take_ctrl | (no parameters); two runs, random initial state seeds 1 and 2 |
| `test_ss_xfade_ctrl.py` | ss_xfade_ctrl | defaults; XFADE_LEN 1, 2, 4 (worked examples 1 to 3), 8 (example 4), 256 at N_OUTPUTS 4, 32, 4, 1, 3; settle time, early ticks, bypass, eviction ties of each pair of slots, reversal to a source in slot 1 or 2 |
| `test_ss_mix_channel.py` | ss_mix_channel | defaults; N_INPUTS 2 SAMPLE_W 16 XFADE_LEN 2; SAMPLE_W 32 XFADE_LEN 256; N_INPUTS 2 XFADE_LEN 1 |
| `test_ss_mix_bank.py` | ss_mix_bank | defaults; N_INPUTS 2 N_OUTPUTS 1 SAMPLE_W 16 XFADE_LEN 4 (worked examples); N_OUTPUTS 32 SAMPLE_W 32 XFADE_LEN 1; N_INPUTS 3 N_OUTPUTS 5 SAMPLE_W 20 XFADE_LEN 256 |
| `test_snap_select.py` | top level, main path and random traffic | full list: defaults; XFADE_LEN 1; N_OUTPUTS 32 on 64 bits. Short list: XFADE_LEN 2, 256; N_OUTPUTS 1; N_INPUTS 2; SAMPLE_W 16, 32. Ends of the ranges: N_OUTPUTS 32 on 32 bits with XFADE_LEN 256 and AXI_ID_W 8; AXI_ADDR_W 64 with AXI_ID_W 8, N_INPUTS 5, N_OUTPUTS 13 on 64 bits (a salvo at the top of the address space). Random traffic, with fetches while `fetch_busy` and random bypass bits: seeds 11 and 12 (400 ticks) and with faults seed 21 (200 ticks) at the full sets, seed 31 (200 ticks) at the short ones, seeds 13 and 22 at the ends. Illegal parameters must stop elaboration |
| `test_snap_select_salvo.py` | top level, salvo path | all cases (ordering table and clock edges, AXI errors, RLAST errors, bad bytes, unaligned address, 4 KB splits with stalls, stalls, reset mid-fetch and with a take held, rejection causes): defaults; N_OUTPUTS 32 on 64 bits. Bad bytes, unaligned address, causes: N_INPUTS 2. 4 KB splits, AXI errors, causes: N_OUTPUTS 32 on 32 bits. A choice at both ends of the ranges |
| `test_snap_select_xfade.py` | top level, crossfade through the salvo path | defaults (all but the worked examples); XFADE_LEN 4 (worked examples 1 to 3 and all others); XFADE_LEN 1 and XFADE_LEN 2 with SAMPLE_W 16 and N_INPUTS 2 (all but eviction and the worked examples); XFADE_LEN 256 with SAMPLE_W 32 (single crossfade, full scale, eviction, one bypass case); bypass cases (mixed, set and cleared mid-ramp, at the tick edge, all outputs, mute and unmute, with eviction, and at XFADE_LEN 1 no effect) at every set |
| `test_snap_select_cascade.py` | two instances (`tb_snap_select_cascade.sv`) | defaults: take together, bypass bits of each instance's own (one take with complementary halves, one instance all bypassed, bits set mid-ramp), a rejected fetch under the guide's rule, and a wrong take that splits the instances |

tdm_port (defaults `N_CH` 8, `SAMPLE_W` 24): `test_tdm_model.py` (the model against the
specification's timing diagrams); `test_tdm_rx.py`, `test_tdm_tx.py` (each top alone at the
defaults with every case; the loop wrapper at N_CH 32 SAMPLE_W 32, N_CH 1 SAMPLE_W 16 and N_CH 5
SAMPLE_W 20 with a choice; random traffic on seeds 1 to 3); `test_tdm_loopback.py` (the loop
wrapper at the same three sets); `test_tdm_params.py` (illegal parameters stop elaboration);
`test_tdm_frontend.py` (the front end in its own wrapper at two lines); `test_tdm_framer.py`
(the framer in its own wrapper at `N_CH` 32 and 5); `test_tdm_sync_window.py` (the loop wrapper
at the defaults with the testbench model `tb/tdm_port/models/sync_2ff_window.sv` in place of the
synchronizer, which takes each input change one clock late at random, on two seeds).

wclk_lock (defaults `CLK_FREQ_HZ` 300 MHz, `NOMINAL_RATE_HZ` 48 kHz, `LOCK_COUNT` 8,
`LOSS_COUNT` 2, `TOLERANCE` 8, `GLITCH_LEN` 4, `PERIOD_W` 16): `test_wclk_model.py`;
`test_wclk_lock.py` at the defaults (two runs of one build), at 50 MHz with 8 kHz nominal,
GLITCH_LEN 1, LOCK_COUNT 255, LOSS_COUNT 4 (with the run of over 1,000 periods), at 600 MHz
with PERIOD_W 17, 192 kHz nominal, TOLERANCE 128, LOSS_COUNT 16, and at 44.1 kHz nominal with
LOCK_COUNT 1, LOSS_COUNT 1, TOLERANCE 1, GLITCH_LEN 16; `test_wclk_params.py` (illegal
parameters stop elaboration); `test_wclk_timeouts.py` (an acquisition from holdover that times out,
silences longer than the period counter's range; defaults and 44.1 kHz); `test_wclk_glitch_bursts.py`
(bursts of glitches one or two samples apart; defaults and GLITCH_LEN 16); `test_wclk_close.py`
(a spurious edge 2 to 9 clocks after an accepted edge or the lock edge in LOCKED whose update
lowers W (period steps), keeps it, or raises it (a climb of the average across a whole clock
where W steps up), and a next edge one clock past the close, compared with the model over the
whole run; at 50 MHz with GLITCH_LEN 1, at the defaults, and at two sets where that edge loses
the lock within three clocks: GLITCH_LEN 1 with LOSS_COUNT 1, and 50 MHz with 8 kHz nominal,
TOLERANCE 1, GLITCH_LEN 1 and LOSS_COUNT 1);
`test_wclk_relock.py` (a loss, a re-acquisition by a faster word clock and a lock edge before
the flywheel's fire, so that the tick before the lock edge was made in LOCKED: lock edges from
P_int + 1 to just past the window close; at the defaults, at the 600 MHz set and at the
44.1 kHz set); `test_wclk_unloaded.py` (the average's state, the flywheel period and fraction
and the window registers deposited before reset at 0, 1, an average below 2 clocks or all ones,
then reset, a disabled stretch, enable and lock; each in a simulation of its own, at the
defaults, and the average below 2 clocks also at the 50 MHz set).

Every block: `tb/common/test_elab_check.py` runs the elab check on each deliberately faulty
design of `tests/cases/elab/` (a latch, a combinational loop, undriven nets read and unread,
an unconnected input port, a multiply driven net, a tristate net, an asynchronous reset), each
of which must fail with its finding, and on three clean designs, which must pass.

## Known issues

One list, a line and a reason each.

- `snap_select` is laid out only at the defaults and at two smaller sets: the layout of the
  defaults peaked at 20.3 GB, so SAMPLE_W 32 with XFADE_LEN 256 (111,099 cells after synthesis,
  about 1.5 times as many) cannot be laid out on a 24 GB machine; its timing is from synthesis
  only. The layouts repair setup at WC and hold at BC only, and time both at WC and BC (no
  other corner); power is the flow's estimate at its default activity; no IR-drop or
  electromigration sign-off is claimed.
- The bound checkers do not run in `make gls`: Icarus runs no concurrent assertions and cannot
  read the RTL package, and the checkers bind to units that synthesis flattens. The gate-level
  run checks known outputs and the model's values only, with zero delays (no SDF).
- The X checks of the checkers (`!$isunknown` on the outputs) cannot fire under Verilator,
  which simulates two-state values; no four-state simulator with concurrent assertions is run.
- The unit test wrappers check no parameter ranges (only the tops do): a wrapper linted at an
  illegal value, `N_OUTPUTS` 33 for example, passes `make lint`.
- `make elab` leaves out wires tied to x whose names are those of a function's or task's formal
  argument (`<scope>.<function>.<argument>`): read_slang makes such a wire, never driven or
  read, for every argument of a function declared in a module, and the netlist does not tell it
  from a design net; a real undriven net in a generate block or instance named like a function
  would be missed there. read_slang ignores a misspelt `-G` without a message (Verilator in
  `make lint` rejects it).
- `make formal` does not prove `wclk_lock`'s tick timing with a word clock (the LOCKED and
  HOLDOVER gap bounds): k-induction at k = 3 and 4 ran past 25 minutes undecided and PDR did not
  converge, so that task is left out; simulation checks those bounds. The proofs also leave out
  `wclk_lock`'s lower gap bound of half a period, `tdm_rx`'s 64-clock spacing of `rx_frame` (it
  needs the pin-timing assumptions) and the value of each `sdout` bit.
- `bash .ci/run` took 13 min 18 s on the 8-core machine it was last measured on, above the ten
  minutes it aims at: the suite's 4,709 s of worker time would take about 10 minutes on 8
  workers even if spread evenly, and lint, elab and the installs add about 1.5 minutes. An
  earlier run of main, with two parameter sets fewer in `test_wclk_close.py` (196 s of worker
  time now), took 8 min 43 s on another 8-core machine; the two machines were not compared.
- `make coverage` measures no expression, condition or FSM coverage; four of its bins are hit by
  three runs or fewer (named in its report), so a change to those tests can lose them; the
  cover module reads internal signals of take control and crossfade control, so renaming them
  breaks the top-level builds.
- The mutation tables locate each fault by its text; where the text occurs more than once in
  its file (8 of 62 rows), by its occurrence number, which an identical line added above it
  shifts silently onto another line. Of the 32 faults of `tdm_port` and `wclk_lock`, 28 are
  killed by bound checkers, several of which mirror the RTL's structure (lines bypassing the
  synchronizer, for one, would need a test at the specification's minimum hold without them).
- The coverage waivers name their points by line number: an edit that shifts a waived line
  fails `make coverage` (a stale waiver) until the waiver is renumbered.
- At one output the crossfade checker's slot-role assertions cannot see the last write of a
  pass before the next test resets the unit (they sample one clock after the write); the unit
  test at four outputs is where they see every write.
- `make formal` proves take control against an abstract model of the fetch unit and tables,
  not against the real units; crossfade control is proved only at `N_OUTPUTS` 1 and 2 and
  XFADE_LEN 1, 4 and 8, by PDR (not k-induction); its target choice, eviction and the
  cancellation of the engine by an early tick are checked in simulation only.
- `tdm_port`: after FSYNC stops while BCLK runs, `rx_pcm` keeps the last complete frame (only
  `rx_valid` low says so); with delay 0 the transmitter sends nothing in the first frame after
  enable and loads during it give one overrun; loads while BCLK is lost keep pulsing
  `tx_overrun`. These follow the specification but an integrator may not expect them.
- `tdm_port`: the front end at one line (the transmitter's) runs only inside `tdm_tx`, not in
  its own unit test.
- `wclk_lock`: a word clock lost soon after lock is held with up to about one clock of period
  error (about 160 ppm at 48 kHz), because the average has had only `LOCK_COUNT` updates; a
  word clock that is too fast pulses `err_range` on every edge, with no sticky flag; a word
  clock high at reset gives one false edge if the block is already enabled (one extra
  acquisition period).
